============
Verification
============

The block is verified at three levels. Murphi models check the replay
protocol, the receive pipeline, the training handshake, the sideband's requests
across a link-domain reset, the deal and merge turns of the bonded build and
the epochs and keys of the crypto build, whose RTL is not built. Unit testbenches
check each unit against a model written from the specification. A two-die
testbench joins two adapters through a behavioural PHY model and a lossy
sideband channel, and a transaction-level model of the link predicts every
delivery. Every test is listed in ``dv/tests.txt`` with its seed and runs
under ``make test``. Results are those of the runs named below; what was not
run is listed in the known issues.

Protocol models
===============

The models run under ``make model`` with rumur, outside continuous
integration. Each was run on this design and finished with no error.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 32

   * - Model
     - Size
     - States, run time
     - Left out
   * - ``model/replay.m``
     - one direction and its ack and NAK channel, 3-bit sequence, replay
       buffer of 4, 12 messages, forward channel of 3 flits, reverse of 2
     - 1,243,390 states, 19 s on 8 threads
     - the second data direction, cycle timing and the pipelines, x32,
       credits and slot contents, the retrain request after repeated timer
       expiries, reordering inside a channel
   * - ``model/rx_pipeline.m``
     - cycle-by-cycle receive pipeline, 5 flits of 3 slots, 5 two-slot beats
       of one channel with 3 context headers, a receive buffer of 2 entries,
       at most 2 corrupted flits
     - 273,928 states, 74 to 117 s on 8 threads
     - link reset, sequence wrap and the duplicate window, retry's NAK state
       (the sender may go back at any clock instead), x32, the AW, AR and B
       channels, more than one straddling channel
   * - ``model/train_hs.m``
     - two dies' sideband engines and sequencers, sessions, epochs and
       request identity modulo 2, one frame in flight each way, one fault per
       run (a full, sideband-only or link-domain reset, a timeout, a unit
       failure, a lost marker or a retrain), unbounded frame loss
     - 2,861,643 states, 99 s on 8 threads sharing 2 cores
     - the mailbox crossings, remote register access, timing, the PHY units,
       rate and capability values other than fresh
   * - ``model/sideband.m``
     - requests of die A to die B in one session with their replies, one
       frame on the wire each way, the mailbox crossing, the held message and
       the outstanding request of A, a single-entry link-side mailbox at B,
       message numbers modulo 4, two link-domain resets of A, unbounded frame
       loss
     - 92,520 states, 1 to 2 s on 8 threads sharing 1 core
     - B's requests and A's replies, sessions and the sideband-domain reset,
       remote register access, timing, including that of the crossings, and
       message codes other than one link-side code and ``SBM_VOID``
   * - ``model/bond.m``
     - one direction, two in-order link stacks on two modules, a channel of 3
       single entries and a channel of bursts of 2, 3 and 1 beats, one entry
       per send queue and receive buffer, 2 flits in flight per module, 2
       retrains that may change the placement, 1 link reset with requests
       accepted while the link is down
     - 115,120 states, 11 to 16 s on 8 threads
     - the reverse direction and its acks, CRC errors and the lockstep drop,
       timing, the AR, B, R and S channels, x32 and unequal module widths
   * - ``model/crypt.m``
     - one secure stream on one link stack and one direction with its ack
       channel, 2-bit sequence, replay buffer of 2, 3 entries, credit of 2,
       ``EPOCH`` of 3, 3 counter values, 3 keys, forward channel of 2 flits,
       reverse of 1, two faults among 2 retrains, 1 link reset and 1
       link-domain reset, unbounded flit loss
     - 7,342,194 states, 108 to 119 s on 8 threads
     - the second direction, several streams in one flit, classification,
       timing, bypass, unequal settings, integrity failures, the bonded
       build, the credit loop

The replay model checks delivery exactly once and in order, that no entry is
freed before its ack, the window bound and progress (from every state all
messages can be delivered once losses stop). It showed that the replay timer
is needed for progress even without lost acks, because the NAK is sent once,
and fixed the edges of the duplicate and NAK windows and the replay pointer's
skip when an ack overtakes it.

The receive pipeline model checks that every beat is read once, in order and
with its own context, that no write lands on an unread entry and that an
accepted flit never meets the free-space gate. It found that dropping only
the unpacked flits behind a dropped unpacked flit loses data, so every flit
behind it is dropped.

The training handshake model checks that no die takes a stale reply, that
both dies hold the same lane maps when active, that link-layer state agrees,
that the partner sends the deskew pattern while a die correlates, that a
single fault never ends in FAILED, and that both dies can always reach
ACTIVE. Every ``SBM_CAPS`` that reaches a die past its capabilities exchange
is taken as a restart of the partner, which is not counted, and the epoch
is kept over a link-domain reset and reset with the sideband. It led to the quiet time after a sideband reset, the attempt epochs,
and the final FAIL message.

The sideband model checks that no message handed by A's link side before a
link-domain reset reaches B's link side once A's sideband has seen the void
request, that the messages handed after the last reset arrive once and in
order, that a void never reaches B's link side, that A takes no reply to
another request, and that every message handed after the last reset can
still be delivered once losses and resets stop. A request whose only frame is
cut short is checked both dropped and replaced by a void. With the sideband
voiding nothing, a request whose frame was lost before the reset is
retransmitted after it and delivered. A void whose reply must carry ``SBM_VOID``
never completes when B had taken the request it replaced, and dropping a
request that was sent lets the reply to it acknowledge the next one.

The bonded model checks delivery once and in order per channel, that W
beats stay with their burst, that the deal and merge turns stay aligned, and
progress. With the turns restarted at link-layer init instead of in the
flush handshakes it delivers requests X and Y, accepted while the link is
down, in the wrong order. Restarting only the merge turn at link-layer init
passes, because no entry reaches a receive buffer between its flush and
link-layer init. The bonded build's RTL restarts the deal turn in the
send-queue flush and the merge turn in the receive-buffer flush, as the model
requires, and the turn proof below and the unit and two-die tests check it.

Proofs
======

``make formal`` runs the SymbiYosys proofs in ``formal/`` side by side, in
continuous integration. A bounded proof states its depth in its ``.sby``
file. The clocked assertions are sampled one step late, so the last checked
step is one less than the depth.

.. list-table::
   :header-rows: 1
   :widths: 18 40 18 24

   * - Proof
     - Properties
     - Depth
     - Result
   * - ``rd2d_retry``
     - two units back to back over lossy channels, depth 4, 3-bit sequence:
       every accepted flit is the next message, nothing freed before its
       ack, window bound, ack progress within 20 link clocks once losses stop
       (replay timer of 6 or less)
     - bounded, 36
     - passes
   * - ``rd2d_credit``
     - available credit between zero and its initial value, and conserved
     - bounded, 8
     - passes
   * - ``rd2d_lane_map``
     - the transmit and receive decode of the map against reference ranks:
       every logical lane goes to a good lane and back for up to four
       failures, and both directions agree for the same map
     - bounded, 5, as two tasks (transmit, receive)
     - passes (264 s and 259 s)
   * - ``rd2d_train_seq``
     - no training step outlives its step timeout and a restart of the
       partner starts a new attempt at ``TS_SB_UP`` with its count of failed
       attempts kept (every input free), and training reaches ``TS_ACTIVE``
       or ``TS_FAILED`` within ATTEMPTS x 20 x (64 x STEP_TIMEOUT + 1) link
       clocks of its start or of the last restart of the partner whatever the
       partner does (step timeout 1 to 31)
     - unbounded (induction, 4 steps)
     - passes (33 s)
   * - ``rd2d_train_seq_x128``
     - the same properties in the bonded build (``MODULES`` of 2)
     - unbounded (induction, 4 steps)
     - passes (38 s)
   * - ``rd2d_train_seq_crypto``
     - the same properties in the crypto build (``CRYPTO`` of 1), with
       every crypto input free, integrity failures included
     - unbounded (induction, 4 steps)
     - passes (41 s)
   * - ``rd2d_bond_turns``
     - deal and merge turns of an entry channel and a beat channel, each over
       two stacks with send queues, links and receive buffers of 2 entries,
       free stalls, retrains and link resets: the output is the accepted
       sequence with a gap only for entries accepted before the last
       send-queue flush, every beat stays in its burst, the turns are equal
       on an idle link, and an entry is output at least every third clock
       when nothing stalls
     - unbounded (induction, 4 steps)
     - passes (22 s)

A planted fault in the lane-map decode fails its proof at step 4. The
lane-map proof checks the transmit and receive directions as separate tasks,
each with its own time-out, which ``make proof-rd2d_lane_map`` runs one after
the other. The slot outputs of the bonded build are checked only by the
unit's own assertions in simulation, and the proof holds the mode at flit
transfer and the width at x64.
Restarting the step timer when a die goes back to ``TS_SB_UP`` makes the
training proof fail. The turn proof numbers the entries that the sending port
accepts, and its induction invariant is that the entries held by both stacks,
read in merge order from the merge turn, are the accepted sequence.
Restarting the deal turn at link-layer init instead of in the send-queue
flush makes it fail at step 8, with the reorder that the bonded model found.
Each property is also bound into the unit testbenches as concurrent SVA
(``retry_props``, ``retry_props_small``, ``lane_map_props``,
``flit_tx_props_x64``, ``flit_tx_props_x32``, ``flit_tx_props_half_x32``,
``bond_turns``, and the ``train_seq`` and ``train_seq_bond`` tests).

Subordinate port bench
======================

The subordinate port (``rd2d_proto_sub``) is also tested alone, from
``dv/unit/proto_sub/tb_proto_sub.f``. A random AXI manager drives its
subordinate side, and a partner model answers the pushes into its send queues
through two receive buffers, which the bench models as FIFOs. The manager
takes IDs from a pool of four and from all 256, lengths of 0 to 15 and now and
then of 16 to 255, random gaps before every valid and random BREADY and RREADY.
It presents W beats in AW order, at times ahead of their AW. The partner
answers a write once all its W beats are pushed and a read with ARLEN + 1
beats, keeps the order of each ID, interleaves the beats of reads of
different IDs and can hold chosen IDs for thousands of clocks. The link inputs
follow normal operation, a loss with a later link-up and a still later
``i_active``, and a loss into ``TS_FAILED`` with a later recovery. At a loss
the partner forgets what it holds and the receive buffers are emptied, in
the same clock or, with ``+clear_delay=N``, up to N clocks later.

The bench's reference model checks the following in every clock.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Check
     - Rule
   * - count
     - A write is counted from its AW handshake to its B handshake and a read
       from its AR handshake to its last R handshake. No request is taken at
       64 of its class, with the link down, before ``i_active``, while its
       class still holds a transaction from before the last loss, or in
       ``TS_FAILED`` while its class holds one.
   * - ready
     - AWREADY (ARREADY) is high in every clock where the link is up, active
       and not failed in this and the previous clock, the drain of the class
       ended before this clock (in the first clock with nothing outstanding,
       the link up and active and not failed), the class held fewer than 64 in this and the
       previous clock, and its send queue is ready. This allows one clock of
       lag after a completion and after the end of a drain.
   * - sending
     - Each AW and AR push comes in the clock of its handshake, every W beat
       taken for a sent write is pushed unchanged and in order, and nothing
       is pushed with the link down or for a write that was open at a loss.
       A W beat is taken only for a write whose AW is taken, in the same
       clock at the earliest.
   * - responses
     - Each B and R beat belongs to the oldest open transaction of its ID. A
       B is shown only after the last W beat of its write was taken. R beats
       carry the partner's RDATA and RRESP unchanged, with RLAST on the last
       beat of each read. Valid and payload hold until the handshake.
   * - drain
     - Every transaction open at a loss completes exactly once with SLVERR, a
       read with its beats not yet delivered, each with RDATA zero. Only the
       response shown in the first clock with the link down may still be
       the partner's. Requests taken in ``TS_FAILED`` are answered the same
       way.
   * - end
     - Every request is completed and no response is left in the buffers.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Seed
     - Content
   * - ``proto_sub_random``, ``_s2``, ``_s3``
     - 521, 522, 526
     - 24 phases of random settings, some with a held ID, each ended by a
       loss, a loss into ``TS_FAILED`` or nothing
   * - ``proto_sub_held``
     - 523
     - four rounds in which one to three IDs are held for 6,000 clocks while
       other IDs complete at least 128 writes or reads behind them
   * - ``proto_sub_drain``
     - 524
     - twelve losses, four of them into ``TS_FAILED``, each with held IDs,
       transactions completed behind them, W beats owed and reads part
       delivered, and in the last two rounds more than 64 completed behind
       the held IDs
   * - ``proto_sub_drain_late_clear``
     - 525
     - the drain test with the receive buffers emptied up to three clocks
       after each loss
   * - ``proto_sub_coincide``
     - 601
     - a second request of an ID offered 0 to 47 clocks after the first, so
       that it is taken in the clock where the first completes
   * - ``proto_sub_back_to_back``
     - 602
     - completions of one ID on consecutive clocks, with other IDs between
   * - ``proto_sub_loss_sweep``
     - 603
     - a link loss, every third one into ``TS_FAILED``, at each clock from 0
       to 59 after a burst of requests of two IDs
   * - ``proto_sub_full_table``
     - 604
     - 64 writes and 64 reads of one held ID, then a release, so that a
       completion and a new request follow on consecutive clocks

Each test runs in a few seconds, and all ten pass on this tree in the
simulator (``make test``). To check the checks, a behavioural port was
written from
this specification outside the repository: the six tests pass on it, and
each of thirteen faults planted in it one at a time (slots freed in issue
order, a drain answered OKAY or with data, a B before the last W beat, a
newest-first drain, two clocks of ready lag and others) fails at least one
of them. A pop of a receive buffer with the link down is seen only by
``proto_sub_drain_late_clear``.

The table of the port was also checked outside the repository against a
copy of the RTL with a shadow model, which gives each slot its issue number
and checks in every clock the chains of each ID, the free list, the age of
every slot, the beats left of every read and the counts. The ten tests and
the protocol unit's tests passed with it, as did ``proto_sub_random``,
``_held``, ``_drain`` and ``_drain_late_clear`` on seeds 1001 to 1020 but
one (see the known issues). A bounded proof of that copy at 4 slots and
2-bit IDs found no fault up to step 25 and was stopped undecided in step 26.

Send-queue valids
=================

The read-side valids of the clock-crossing FIFO (``rd2d_async_fifo``) that
holds each send queue leave from a register, for the layout of the protocol
unit. The register takes the valid of the next clock, formed for each pop
value from the next synchronized write pointer, the next read pointers, the
next head bank and the next state of the reset handshake, and gated by the
read reset's next value (``i_rd_rst_n_next``, the D input of the protocol
unit's ``link_run_r``). The FIFO's assertions ``a_rd_valid_now`` and
``a_rd_rst_next`` compare, in every simulation from the read side's first
reset on, the registered valid with the combinational valid of the earlier
tree and the read reset with the past clock's next value.

The registered FIFO was also compared with the FIFO of the earlier tree
outside the repository, both side by side with the same inputs and every
output compared in every clock, at the parameter sets of the send queues
(16 entries, two banks and two ports; one bank, two ports and chasing
pointers). In the simulator, random pushes and pops within the FIFO's rules
and resets of either side at random times, including resets shorter than
the specified 16 clocks, gave no difference over 80 runs of 200,000 read
clocks and four of 5,000,000, and faults planted in a copy (a valid one
clock late, the present read reset in place of its next value) were
caught. A bounded proof of the same comparison passed 400 steps for the
queues held in registers, and 251 steps for the banked queues, whose step
252 was undecided when it was stopped, so neither is a full proof. Before
the first read clock edge the registered valid is unknown where the old one
was 0; from that edge on, with the read reset held, it is 0. The send-queue,
latency, port-rate and reset tests of the two-die bench (22 tests, among them ``top_txq_stress``,
``top_txq_pairs``, ``top_txq_stress_x128``, ``top_latency``,
``top_det_latency_17g07``, ``top_bond_port_rate_rw_det`` and
``top_reset_link_a``) passed on the changed RTL, and so did every test of
``dv/tests.txt`` under ``make regress`` (Known issues).

Two-die tests
=============

Every requirement figure is measured by a two-die test or by ``make sweep``
and is quoted with its make target in the README. Beyond the traffic,
saturation, workload and retrain tests, the two-die suite covers:

* the skew corner (one lane at 8 words plus 31 bits beside a lane at zero)
  at each rate, crossed lanes that fail correlation and are repaired, a lane
  that carries a shifted copy of another lane's stream and is repaired, a NAK
  during replay while the flit carrying the ack is corrupted, a partner
  reset under saturated traffic, and a rate change through every rate with
  the replay buffer non-empty;
* flit errors at x32, degraded and forced, at 1e-3 and in bursts, a replay
  timer that reaches the retrain limit, and sideband retransmission limits
  during a remote access and during training, where a lost ``SBM_STEP`` is
  sent again until the partner's step timeout fails the attempt;
* ``TS_FAILED`` through a silent sideband and through too many dead lanes,
  with the completions, the SLVERR answers afterwards and a retrain that
  brings the link back;
* ``TS_FAILED`` from the first training through each reason that a die
  sends in ``SBM_FAIL``: a stuck track lane (clock calibration), dead lanes
  in both halves (lane map) and a partner whose map echo differs from the
  map (echo mismatch), with the status, the interrupt causes, the number of
  attempts and every ``SBM_FAIL`` on the wire checked, the SLVERR answers of
  a die that was never up, an ``ATTEMPTS`` value written while the link
  domain is in reset, and a retrain that brings the link back;
* each domain reset alone on each die in mid-traffic, with an access on every
  port in the first cycle after the reset, ``SB_UP`` set again on both dies
  within 6,400 sideband clocks of a sideband-domain reset, and
  ``REG_CNT_DROP`` on both dies when a stream packet is held open across a
  link-domain reset of its sender;
* the stream input of die A across a link loss, with two-beat packets
  offered in every fabric clock: a link-domain reset of die A at a packet
  boundary, in both builds (``top_stream_link_loss``,
  ``top_bond_stream_link_loss``), and a link-domain reset of die B
  (``top_stream_partner_restart``). No first beat of a packet may be taken
  from die A's link loss until its link is up again, no beat taken in that
  time may reach die B, the beats taken before the loss must arrive as a
  prefix, and every beat taken after the link-up must arrive. The link-up is
  known only from the status reads, so the window ends 48 sideband clocks
  plus 20 link clocks before the first read that shows ``TS_ACTIVE``, and a
  beat taken after that is checked only by the scoreboard. Die A's own reset
  is taken as its link loss 4 fabric clocks after the reset is asserted.
  After a reset of die B, the link loss of die A is taken from the first
  status read that shows it in ``TS_LL_INIT`` or ``TS_MARKER``;
* a link-domain reset of die A, held for 20 sideband clocks, while die B
  is at one step of the first training after reset (``top_train_reset_*``,
  at ``TS_PHY_RATE``, ``TS_EYE``, ``TS_AGREE`` and ``TS_MARKER``, and at
  ``TS_EYE`` with ``ATTEMPTS`` of 1). Die B's step is taken from its status
  reads, so the reset falls at the first read that shows the step or a later
  one. The link must come up within the link-up requirement of the reset's
  release, no ``SBM_FAIL`` may be sent and no die may enter ``TS_FAILED``,
  and traffic is then checked;
* restarts of the partner with ``ATTEMPTS`` of 1 on both dies
  (``top_restart_*``): a link-domain reset of die A while die B is in
  ``TS_PHY_RATE``, ``TS_CLK_CAL``, ``TS_DESKEW``, ``TS_AGREE`` or
  ``TS_MARKER``, a restart that reaches die B in ``TS_LL_INIT``, and three
  resets in one training, each once die B has restarted from the previous
  one and reached ``TS_CLK_CAL``, ``TS_EYE`` or ``TS_AGREE``
  (``top_restart_thrice``). The ``TS_DESKEW`` case also runs in the bonded
  build. Die B's step is taken from its status reads, except that die B
  leaves ``TS_LL_INIT`` before its status reads can show it, so that reset
  is asserted at the last bit of die A's ``SBM_MAP_ECHO`` on the wire, and
  die B passes ``TS_LL_INIT`` with die A in reset and takes the new
  capabilities in ``TS_MARKER``. Both dies must reach ``TS_ACTIVE`` within
  the link-up requirement of the last release, no ``SBM_FAIL`` may cross the
  sideband, ``REG_STATUS.FAILED`` and the ``FAILED`` interrupt cause must
  stay clear on both dies, nothing of die A's abandoned attempt may reach
  die B (see the next item), and traffic is then checked;
* messages of an attempt abandoned at a link-domain reset of die A, in
  every partner-restart test. The sideband wires are logged as the
  receivers take them. From the reset on, die B's receiver must take no
  training request of die A (``SBM_CAPS`` to ``SBM_MAP1_ECHO``, and
  ``SBM_CRYPT`` and ``SBM_CTR`` in the crypto build) until die A's new
  ``SBM_CAPS``, and none of the abandoned epoch after it, and die B's
  replies must show no such request taken as new. A frame whose last rising
  clock edge went out within 4 sideband clocks of the first link clock edge
  that sampled the reset is excused, and ``SBM_VOID`` and frames cut short
  are allowed. Die A's ``SBM_STEP`` 3 is corrupted on the wire so that die B
  discards it, and die A is reset 11 link clocks after that frame ended,
  with ``ATTEMPTS`` of 1 and of 0 and in the bonded build
  (``top_restart_lost_step3``, ``top_restart_lost_step3_attempts0`` and
  ``top_bond_restart_lost_step3``). The reset also comes while that frame is
  on the wire (``top_restart_cut_step3``) and at the first word of die A's
  deskew pattern, before the frame starts (``top_restart_handed_step3``).
  ``top_restart_random`` resets die A at 12 random points of a first
  training, each from a reset of both dies' sideband and link domains. Each
  must end as a restart of the partner above;
* the count of failed attempts over a restart of the partner
  (``top_restart_count``): with ``ATTEMPTS`` of 2 on die B, the track lane
  into die B is held low so that its clock calibration finds no edge, die
  A is reset in die B's second attempt, and the track lane is held low again
  once die B has restarted. Die B must send ``SBM_FAIL`` with reason 2, then
  no ``SBM_FAIL`` for the restart, and then the final one, and end in
  ``TS_FAILED`` with ``REG_STATUS.FAILED`` and the ``FAILED`` cause set, and
  die A must follow it into ``TS_FAILED``;
* software retrains in ``TS_ACTIVE`` while the sequencer's last ``SBM_STEP``
  is unanswered and while a remote read holds the sideband;
* drift in both signs, at x32, at the smallest and largest hysteresis and up
  to the drift headroom retrain, and at x32 with drift steps in both halves
  of a flit, where every code move must follow a first half;
* deterministic release over 20 retrains at each rate and at x32, a small
  ``OFFSET``, and a link-domain reset in deterministic mode;
* the low-latency adapter latency at forced x32, held to the specification's
  bound for that width;
* the low-latency adapter latency of the first beat of W, R and S each way,
  one channel at a time on an idle link, at x64 and at forced x32
  (``top_latency_channels``). A write is one AW and one W beat, and the R
  beat of a read is timed from its handshake at the partner's manager port.
  Each channel takes 20 transfers at free-running fabric clocks, whose phase
  to the link clock drifts between transfers, and 20 at each of two fixed
  phases, with both fabric clocks locked to the link clock and every transfer
  offered at the same link slot of the requesting die. Every figure must be
  within the bound of its width, and the 20 figures of one fixed phase must
  be identical. Every delivery must also fall on the fabric edge that the
  stages of Low-latency mode give. The packer can pop in the cycle that
  starts at the first link edge after the handshake (at x32, from there the
  first cycle of even multiframe count), the first word is driven 5 link
  clocks after the pop (8 at x32), and the entry is taken at the third
  fabric edge after the end of cycle L + D + 3, with D read from
  ``REG_LATENCY``. A W beat is taken no earlier than the fabric clock after
  the predicted AW handshake. The simulator has no metastable samples, so
  the prediction is exact. On seed 401 the figures were 14.5 to 15.5 link
  cycles at x64 and 18.3 to 20.7 at x32, every fixed phase gave one figure,
  and all 720 deliveries fell on the predicted edge;
* the send queues of W, R and S filled and drained again and again
  (``top_txq_stress``, and ``top_txq_stress_x128`` on the bonded build).
  Both dies saturate all three channels with reads and writes of 1 to 32
  beats and stream packets of 1 to 32 beats, while the receiving die's
  outputs are stalled at random, for 1 to 8 or 600 to 3,000 fabric clocks,
  on the stream output, on the manager port, on the B and R outputs of the
  subordinate port, or on all of them at once. Each die runs 40,000 link
  cycles in low-latency mode and 40,000 in deterministic mode at ``OFFSET``
  64, entered by a retrain under that traffic. In each mode every channel's
  sending port of each die must hold a beat untaken for 16 fabric clocks or
  more at least twice. The scoreboard must see every transfer once and in
  order, nothing may be lost or completed, and ``REG_CNT_DROP`` must stay 0
  on both dies. On seeds 402 and 403 each port held a beat so 6 to 11 times
  per mode;
* two beats of one channel in one flit (``top_txq_pairs``). Both dies send
  single-beat writes and stream packets of one or two beats back to back
  for 15,000 link cycles, then single-beat reads and the same packets, while
  the receiving die drops ready for exactly one fabric clock at random on
  one group of outputs or on all of them. A flit carries two beats of a
  channel when a data slot of that channel follows the last slot of a beat,
  or when it holds more data slots than a beat has. Each direction must
  carry such flits of W and S in the first phase and of R and S in the
  second, and the scoreboard checks are those of the stress test. On seed
  404 the two directions (A to B, then B to A) carried 3,526 and 3,557 such
  flits of W, 2,801 and 2,051 of R, and 6,831 to 8,437 of S per phase.
* the outstanding limit of the subordinate port while the partner's fabric
  holds the answers of some IDs (``top_outstanding_held``, and
  ``top_bond_outstanding_held`` on the bonded build). Die A's port is offered
  a single-beat read and write of one ID, then 126 single-beat reads and 126
  writes over 15 other IDs, each with its own address. Die B's memory holds
  the R and B of the first ID for 60,000 of its clocks and answers every
  other request at once, letting other IDs pass the held one. The test
  counts the outstanding reads and writes at die A from the handshakes, as
  the interface defines them. Neither count may exceed 64, and while the
  link is up a request may wait with fewer than 64 of its class outstanding
  for at most 64 fabric clocks, which covers send-queue and credit stalls.
  Within 10,000 link clocks of the first offer all 128 reads and 128 writes
  must be taken and the 252 of other IDs answered. After the hold the held
  pair must be answered once, OKAY, with the memory's data. Every R beat must
  carry the data of the oldest open read of its ID, and the scoreboard
  checks the per-ID order of R and B as in every test. A random variant
  (``top_outstanding_random``) runs bursts of 1 to 16 beats over 16 IDs with
  BREADY and RREADY high in 70% of clocks, in four rounds that each hold
  three IDs for 2,000 to 12,000 memory clocks, with the same count and wait
  checks.
* the raw-byte efficiency at a flit error rate of 1e-3 in deterministic mode
  at ``OFFSET`` 64 (``top_efficiency_err_det``), against the 78% of the
  requirements, where ``REG_CNT_LATE`` of both dies must also rise. On seed
  218 it measured 88.9% (A to B) and 89.2% (B to A) under ``make test``.
* the same figure with write bursts and stream packets alone, no reads, in
  deterministic mode at ``OFFSET`` 64, clean (``top_efficiency_wr_det``,
  against 85%) and at a flit error rate of 1e-3
  (``top_efficiency_wr_err_det``, against 78%). On seeds 220 and 221 they
  measured 92.4% each way, and 88.8% (A to B) and 90.1% (B to A), under
  ``make test``. With 64-entry W, R and S buffers they gave 62.7%, and 61.5%
  and 62.1%.

The error rounds of ``top_det_latency_17g07`` may take 40 round slots to
drain, because a lost replay is recovered only by the replay timer. With 4
slots the test ran out of time on seed 2 in an error round, on the tree before
the hold count as well. With 40 it passes on seeds 43 (its own) and 2, and it
passed on seed 3 before the change.

Bonded build
------------

The bonded build runs on the same testbench from ``dv/top/tb_top_x128.f``,
which sets ``MODULES`` to 2. Each direction has one PHY model per module,
seeded on its own (skew, eye, jitter, bit errors, drift, dead and crossed
lanes), each with its own forwarded clock, and the reference model and
scoreboard check every delivery as for x64, because the bond does not show at
the fabric ports. The flit monitor learns each direction's placement from the
receiver's ``SBM_MAP`` and checks sequence numbers and credit rotation per
stack, splitting the flits of a shared module by the slot rule. In
deterministic mode the copy of each flit that the receiver took is found from
its acks, because a lockstep drop can discard a good flit, and the late counts
of both stacks must equal ``REG_CNT_LATE`` and ``REG_S1_CNT_LATE``.
The scoreboard also counts the entries that the merge holds behind the other
stack, by the rule of Merge holds in the interface document (section Bonded
latency modes). Each taken copy is given its commit cycle, ``OFFSET`` link
clocks after its launch when on time, and when late 3 link clocks after its
arrival at D but no earlier than the link clock after the flit taken ahead of
it on its stack. Its slots are unpacked per stack and channel into entries
(a request, a response, or a beat at its eighth data slot), each entry is
given its publish cycle, and the entries are grouped as the merge turn takes
them. An entry is held when the group ahead of it on the other stack ends
with an entry published in a later link clock. The held entries of each stack
must equal the rise of ``REG_CNT_HELD`` and ``REG_S1_CNT_HELD`` exactly,
read 22 link clocks and 16 sideband clocks after the last traffic. The
group count starts when the flit log starts, so the log must start while
both turns are at stack 0. The model
measures the loop from a copy to its covering ack on copies that were sent
once. Before its first decision on a stack it takes eight such samples and
uses the least, because the lockstep drop can resend the first copies after
the log starts, and the ack slot of a shared module makes the loop vary by a
link clock. A test fails when a logged flit is left undecided at its final
scan.
``dv/top/tb_top_x128_x64.f`` pairs a bonded die with an x64 die for the
other-build failure. The tests (``top_bond_*``) cover link-up at every rate,
traffic with backpressure, flit errors, retrains under traffic, module 1 at
8 words plus 31 bits of skew beside module 0 at zero, a module dead in one
direction (each in turn), x32 beside x64, errors on one stack in both latency
modes and on a shared module, a retrain after which a module no longer trains
and a later one after which it trains again, link and partner resets under
traffic with requests taken while the link is down, a lost ``SBM_MAP1`` and
``SBM_MAP1_ECHO``, drift of one step per 10,000 cycles in opposite signs on
the two modules, the bonded registers, and the targets.

``make sweep SWEEP_ARGS=--bonded`` trains the bonded build over the same
200 seeds, with skew up to the limit across all 136 lanes of both modules, and
prints each miss with its module. On this tree it brought every seed up
within 67,838 to 68,675 link cycles, with 54,400 of 54,400 lanes within one
step of the true centre.

In the flit-error rounds of the bonded deterministic test a beat on a flit
that was hit or replayed is only counted, and so is a beat that the
scoreboard finds held by the merge. Every other beat must arrive on time. The
first beat of each transfer must keep its latency exactly. A later beat can
wait on the sending side behind the replay, so it is measured from the
on-time commit of its own flits and must reach the fabric within one fabric
clock of the first round, which is how the x64 test checks the release under
errors. A late beat that the scoreboard has not decided fails as well. In
the retrain rounds no beat is excused, so a beat that the merge holds must
keep its latency of the first round like any other. The hold counts are
checked in the retrain rounds, in the error rounds of
``top_bond_det_latency_*`` and in ``top_bond_stack_errors_det``.

``top_bond_port_rate_det`` checks the port rate of ``top_bond_port_rate``
in deterministic mode at ``OFFSET`` 64, against 95% of one beat per fabric
clock on each of the six ports. At 17.07 GT/s the memory behind each manager
port answers the reads of different IDs out of order and interleaves their
R beats at random. On seed 222 every port took 99.9% or 100.0% under ``make
test``.

The port-rate tests under read and write load (``top_bond_port_rate_rw_det``,
``top_bond_port_rate_rw`` and the x64 ``top_port_rate_rw_det``) answer each
read 2 to 8 fabric clocks after its AR and send every R beat from the read
opened last, so the older reads of other IDs stay open longest, which AXI
allows. The port monitor counts the subordinate port's outstanding reads and
writes from its handshakes and prints, for each class, the fabric clocks of
the window in which a request waited with fewer than 64 outstanding. The
tests fail if a class ever holds more than 64. On seeds 1 to 20 and 406,
``top_bond_port_rate_rw_det`` carried R at 0.998 to 1.000 beats per fabric
clock on both dies and W at 1.000, and no AR waited. A write waits one clock
after a completion whenever 64 are outstanding, since the count is a
register, so the x64 test shows such waits with 63 outstanding.

``top_bond_efficiency_12g8_err_det`` measures the raw-byte efficiency at
12.8 GT/s and a flit error rate of 1e-3 in deterministic mode at ``OFFSET``
64, where the lockstep drop makes both stacks replay together, against the
78% of the requirements. Both dies must also count late flits. On seed 219 it
measured 84.2% (A to B) and 82.9% (B to A) under ``make test``, and 83.0% to
84.7% on seeds 2 and 3.

With the design's hold counters, ``top_bond_det_latency_17g07`` (seeds 210,
2 and 3), ``top_bond_det_latency_12g8`` (seeds 209, 2 and 3) and
``top_bond_stack_errors_det`` (seeds 111, 2 and 3) passed under ``make
test``, and the scoreboard's hold count of every stack equalled the design's
in every phase. No retrain round counted a hold. In the error rounds of the
latency tests every held entry was on a replayed flit (11 to 31 entries per
direction, all on stack 1), so no beat of an on-time flit was excused from
the latency check by a hold, and that path of the check has not been
exercised in a two-die test. ``top_bond_stack_errors_det``, with saturated
traffic, backpressure and a flit error rate of 5e-3 on stack 1, counted
1,802 to 2,557 held entries of 7,846 to 8,455 per direction.

At 4.27 GT/s (``top_bond_det_latency_4g27``, seed 207, ``make test``) every
retrain round held one S beat in each direction, the first beat of stack
1's group, because the second beat of stack 0's group ended in the next flit
of stack 0. Each die counted 20 held entries of stack 1 over the 20 rounds,
as the scoreboard did, and the held beat kept 292.19 fabric clocks (A to B)
and 291.81 (B to A) in every round, as every other beat kept its latency of
the first round.

Unit benches of the bonded units: the protocol testbench and its case tests
with two stacks of different and changing flight times (``proto_x2`` and its
variants, and the bonded model's counterexample as ``dealt_after_reset``),
two cross-wired receivers for the lockstep drop (``flit_rx_lock``), a stack
on a shared module (``flit_tx_half_*``), the merge-hold count
(``rd2d_proto_held``) checked in every link clock against each bench's own
count of the rule of the interface document, for AW, AR and B at every
placement and width in ``flit_rx_lock`` and for all six channels in
``proto_x2``, the deskew over 136 lanes
(``deskew_bond``), the crossbar in both placements (``bond_xbar``), the
sequencer back to back with two modules (``train_seq_bond_*``), and the
register file with two modules (``regs_x128*``).

A partner that follows the specification always echoes the map it
received, and a corrupted echo fails the sideband CRC. The echo test
therefore flips the failed lane count of every ``SBM_MAP_ECHO`` in the
sideband channel and corrects the frame's CRC, so that the die sees a
well-formed echo of a different map.

A fabric-domain reset takes effect at the first fabric edge that samples it
low, where the port and the agents attached to it are reset together. The
port monitor counts no handshake at an edge that samples the reset low, and
the scoreboard drops the die's port state at the first such edge, once the
handshakes of the edge before it have been counted.

``make sweep`` trains 200 seeded PHY models at 17.07 GT/s and x64 and prints
every seed's link-up time and every lane whose code is more than one step
from the true centre. It runs outside continuous integration. Its last run,
on this tree, trained all 200 seeds: link-up took 62,996 to 64,047 link
cycles and all 27,200 lanes were within one step of the true centre. The eye
sweep repeats its first dwell when the tracker moves in it, which adds one
dwell (about 520 link cycles at the default dwell) to such a link-up.

The seventeen error-path tests of ``dv/top/top_tests_errors.svh`` were also
run once on each of seeds 2 to 9 in place of their listed seeds, with
``python3 dv/run_tests.py --seeds 2,3,4,5,6,7,8,9`` and the test names. Of
the 136 runs, 127 passed at first. Each failing run is kept in
``dv/tests.txt`` under the test's name with ``_s`` and its seed. Six of them
came from the fabric-domain reset tests, where the port monitor counted a
beat at the edge that samples the reset, which neither the port nor its
agent takes. With the monitor and scoreboard taking the reset at that edge,
seeds 2 to 9 of both fabric-domain reset tests pass.

The two runs of seed 2 failed at the first link-up, where the eye sweep took
the drift tracker's correction of the clock calibration as drift and read a
window of the minimum width one step short. The run of seed 4 read
``REG_CNT_REPLAY`` before the status mirror carried the replay on resume.
The sweep and the calibration were corrected and the test now waits out the
mirror, so all nine runs pass.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Test
     - Seeds that failed before the fixes
   * - ``top_skew_rates``
     - 2
   * - ``top_corr_repair``
     - 2
   * - ``top_nak_replay_ack``
     - none
   * - ``top_partner_reset_sat``
     - none
   * - ``top_rate_replay``
     - 4
   * - ``top_x32_errors_degrade``
     - none
   * - ``top_x32_errors_forced``
     - none
   * - ``top_failed_sideband``
     - none
   * - ``top_failed_lanes``
     - none
   * - ``top_reset_link_a``
     - none
   * - ``top_reset_link_b``
     - none
   * - ``top_reset_fabric_a``
     - 4, 6, 9
   * - ``top_reset_fabric_b``
     - 5, 7, 8
   * - ``top_reset_sideband_a``
     - none
   * - ``top_reset_sideband_b``
     - none
   * - ``top_timer_retrain``
     - none
   * - ``top_sb_retx_limit``
     - none

Crypto units
============

The cipher units of the crypto build are tested on their own against
OpenSSL's libcrypto, which the DPI-C library links. A block holds byte k in
bits 8k+7 to 8k, as a flit slot does, and the GHASH multiplier reads the most
significant bit of byte 0 as the coefficient of x^0. The GHASH expectation is
taken from AES-256-GCM over an empty message with a 96-bit IV, whose tag is
the GHASH of the AAD blocks and the length block XOR the encryption of the
first counter block. Keys, blocks and AAD are drawn from the test's seed. The
GHASH of a longer epoch comes from a model written from the specification's
Authentication section (``dv/c/rd2d_ghash_model.c``), which the same test
checks against AES-256-GCM on every one-flit epoch.

The GHASH unit takes one flit per clock: a valid, the mask of the stream's
slots, the header block, the 15 slot blocks, epoch start and end flags and
H^1 to H^16 of the stream's active set. The powers are taken with every flit
whose valid, start or end is set, so an epoch under another key set may
start in the clock after the last one ended. A flit of the epoch with valid
low adds no block, and its start or end still counts. A flit with k blocks
X_1 to X_k adds S = X_1 H^k + ... + X_k H^1, where the power of a slot is
one more than the count of the stream's slots above it. The two multiplier
stages hold two chains, one for the even and one for the odd flits, with
V_j = V_(j-2) H^(k_(j-1) + k_j) + S_j, and a second multiplier forms each
step from the powers of the two flits that follow. The first two flits of an
epoch start both chains from their own sums. At the last flit N the length
block L is added to S_N, the step of flit N-1 becomes H^(k_N + 1) and that of
flit N becomes H, so the output is V_(N-1) H^(k_N + 1) + V_N H, with the
term of V_(N-1) left out of a one-flit epoch. This equals GHASH, because
the running value of GCM after flit N is V_N + V_(N-1) H^(k_N).

The receive unit (``rd2d_crypt_rx``, with its check stage in
``rd2d_crypt_rx_check``) puts each accepted flit into 15 AES pipelines, one
per slot, and two more for the J0 blocks of stream 0 and of the named stream
when their first secure slot of the epoch is in the flit. Each pipeline stage
takes its round key from the flit it holds, so flits under different streams
and key sets follow each other on every clock. The plaintext leaves 16 clocks
after the edge that takes the flit. One clock after that edge the flit reaches
the check stage, which opens, fills and closes a record per epoch (32
records), feeds the GHASH units and compares the MAC slots of the flit with
the record of the epoch that ended 12 flits before. A header names the key set
of streams 1 to 3 only in flits that hold their slots, while the stream's
GHASH also takes the header blocks of the epoch's earlier flits, so each of
these streams has a GHASH unit per key set and the check takes the one named
at the stream's first secure slot. Stream 0 has one unit, which takes the
powers of the set named in each flit. The tag, the encrypted J0 and the
received MAC of each stream are summed into one 96-bit word of the record as
they arrive, and the epoch matches when the word is zero. Records leave in
order, one per clock, and ``o_checked_seq`` is registered from the first flit
of the oldest record still held, so it follows a check by one clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Latency or busy time
     - Test
     - Checks
   * - ``rd2d_crypt_aes``
     - 15 clocks from the edge that takes a block to its output
     - ``crypt_aes``
     - the FIPS-197 example, 3,000 blocks back to back with the schedule
       drawn on every clock under four key pairs, 1,000 blocks with gaps
       and runs of one schedule, and a reset with a full pipeline followed
       at once by 500 blocks; each block against AES-256 ECB under its
       schedule's key, with its key select and latency
   * - ``rd2d_crypt_expand``
     - busy for 14 clocks, then done for one
     - ``crypt_expand``
     - 221 expansions (the FIPS-197 key, 200 random keys each started on
       the clock of the last done, and 20 after a reset part way through),
       with starts and other keys offered while busy; every round key
       against libcrypto's schedule and the hash key against the encryption
       of the zero block
   * - ``rd2d_crypt_gfmul``
     - 2 clocks
     - ``crypt_gfmul``
     - 200 products with 1, then 500 GHASH chains of 1 to 12 AAD blocks and
       the length block, three chains interleaved so that a product enters
       on nearly every clock, then with gaps, and a reset with products in
       flight after which their chains start again
   * - ``rd2d_crypt_powers``
     - busy for 31 clocks at 16 powers, then done for one
     - ``crypt_powers``
     - H^1 to H^16 of 50 hash keys, 10 of them after a reset part way
       through. H^(m+1) is the difference of two GCM tags under one key and
       IV over m AAD blocks that differ only in a first block of 1
   * - ``rd2d_crypt_key``
     - flag up 48 clocks after the commit is taken
     - ``crypt_key``, ``crypt_key_single``
     - 40,000 clocks of two stacks (``crypt_key``, the bonded build) or one
       (``crypt_key_single``) with commits to random
       sides, streams and sets, offered while an expansion runs, together
       with switch requests, send-side switches, receive-side switches,
       retirements and counter exchanges, integrity failures, and a reset of
       the link domain every 2,000 to 6,000 clocks. A model in the testbench
       gives every flag, active set, kept set, pending switch and refusal
       after each clock, and every published set's round keys, H^1 to H^16
       and fixed field are compared with libcrypto at its publish and at the
       end. The run fails unless refused commits, cancelled expansions,
       refused and taken switch requests, sets left at a switch, retirements,
       exchanges, integrity failures, resets and waiting commits all occur
       and every side and stream has been written
   * - ``rd2d_crypt_ghash``
     - 8 clocks from the edge that takes an epoch's last flit to the edge
       that registers its GHASH, at one flit per clock
     - ``crypt_ghash``
     - 300 one-flit epochs against AES-256-GCM with the header block as AAD
       and 0 to 15 slots as plaintext, whose ciphertext the unit hashes;
       690 epochs of 1 to 32 flits against the GHASH model, 300 of them
       back to back or up to three clocks apart, 300 with gaps between
       flits, and 90 around 30 resets part way through an epoch, each
       reset followed at once by a new epoch. Masks are drawn empty,
       full and random, one flit in ten carries no block of the stream,
       every epoch has its own hash key, and gaps carry random inputs.
       Every GHASH is checked with its latency
   * - ``rd2d_crypt_tx``
     - 16 clocks from the edge that takes a flit to the first edge at which
       the retry can take it
     - ``crypt_tx``, ``crypt_tx_stack0``
     - 12 rounds of 1,000 flits and 2,300 more from a packer model in the
       testbench: epochs of 1 to 32 flits with a secure mask drawn per
       epoch, slots of stream 0 and of one named stream per flit, empty
       flits in and between epochs, and the MAC slots of each epoch first in
       flit s + 12. Key switches are made at epoch boundaries, with the
       counter restarted at 0, once the stream has carried a secure slot
       since its last switch. Before one flit in a hundred inside an epoch
       the secure streams change, as at a retrain, once every flit has left
       the unit. The retry stops for 40 to 300 clocks besides
       random backpressure, the input has gaps, a third of the rounds run
       at half rate, and every round ends in a link clear with flits and
       epochs in flight. Half of the clears reload the idle key sets, and
       four are followed by a bypass phase of 200 clocks. A last phase of
       2,000 flits runs at one flit per clock with the retry always ready,
       in which ready must never fall. Every output flit is compared with the model: each
       secure slot against libcrypto's AES-256 of its counter block, clear
       slots unchanged, each MAC against the GHASH model XOR the encrypted
       J0, the header bits, the tags, the order, the count and the latency.
       One-flit epochs whose stream-0 slots are slots 0 to n-1 are also
       checked against AES-256-GCM. The two tests differ in ``STACK``
   * - ``rd2d_crypt_rx``
     - 16 clocks from the edge that takes a flit to its plaintext. The
       checked pointer passes an epoch 4 to 6 clocks after the clock in
       which its MAC flit is offered, and an epoch without MAC slots at
       least 4 clocks after its last flit
     - ``crypt_rx``, ``crypt_rx_s2``
     - A sender model in the testbench packs flits as the specification's
       Epochs, Counter blocks and Authentication sections give them, with
       libcrypto for the keystream and the GHASH model for the tags, and
       the unit takes them with random gaps. Each run has five clean link
       sessions (epochs of 8 with gaps, of 32 and of 1 back to back, setting
       changes, random epochs and settings) with key switches of random
       streams from the third round on, then one session per error of the
       specification's table (a MAC bit, a ciphertext bit, a missing MAC slot, a MAC slot one flit
       early and one late, MAC slots out of stream order, wrong counter
       bits, a MAC slot where no epoch ended, a key-set bit naming an
       invalid set, an epoch of 33 flits and a key-set bit changing inside
       an epoch, each followed by 40 to 100 one-flit epochs before the link
       reset), a clean session, eight link resets in the middle of
       traffic, a bypassed session and a last clean one. Every session
       starts with a link reset and the counter exchange of all four
       streams, and streams 1 to 3 start one below a carry out of counter
       bit 15, 31 and 47. Every plaintext slot is compared at its latency.
       The checked pointer must never move back or pass a flit whose epoch
       has not had its MAC flit taken or holds the error. Every switch pulse
       is expected in the clock after the flit that first carries the new
       set, every retirement only after the old set's epochs and before the
       session ends, every counter after its exchange, and exactly one
       integrity pulse naming the affected stream per error session. A
       setting change is announced either once the unit has taken every
       flit before its number or while flits before it are still to come.
       The agreed setting input moves to the new value with the
       announcement, as it does in the block, and the bypassed unit must
       pass every input through in the same clock

All nine tests pass on this tree (``make test TESTS='crypt_.*'``), each in
under fifteen seconds on a loaded machine, ``crypt_ghash`` also passes with
seeds 2 to 7 and ``crypt_rx`` with seeds 3 to 8. With seed 1 ``crypt_rx``
checks 4,823 flits holding 45,035 secure slots and 882 epochs, with 34 key
switches (15 of them on streams 1 to 3 after the epoch's first flit), 34
retirements, 17 setting changes (7 at once), three counter carries past bit
15, 112 exchanges and 7 link resets while an epoch was open and flits were in
the pipelines, and at most 12 epochs waited for their MAC slots at once. The
two latency figures of the receive unit's row are those of seeds 1 and 2. With
its seed ``crypt_key`` publishes 626 sets, refuses 360 commits and cancels 156
expansions by an invalidation, and ``crypt_key_single`` publishes 610, refuses
290 and cancels 175. Rebuilt with Verilator (``make coverage TESTS='crypt_key
crypt_key_single'``), both pass and reach all 145 lines and 48 branches of the
RTL they build. ``crypt_ghash`` passes in the same build (``make coverage
TESTS=crypt_ghash``) and reaches all 82 lines and 36 branches of its RTL. The
receive unit's tests are left out of that build
(``dv/coverage/skipped_tests.txt``), so its line and branch coverage has not
been measured. In the GHASH unit, a second chain that is not cleared at an
epoch's second flit, a one-flit epoch that keeps the other chain's term and a
last step that ignores the epoch's end, each planted by hand, failed
``crypt_ghash``. A wrong first round constant, a wrong reduction polynomial, a
stage reading the key select of another stage, a multiplier valid that skips a
stage and a powers unit that squares, each planted by hand, failed the unit's
test or assertions. Eight mutant rows were drawn from the crypto units' lines
(``M54`` to ``M61``). Six are caught by their unit's test and two are proved
equivalent. Six more (``M62`` to ``M67``) were drawn from the key unit's lines
and are all caught by ``crypt_key``. Six (``M68`` to ``M73``) were drawn from
the GHASH unit's lines. Four are caught by ``crypt_ghash``, and two run a loop
one step past its array, whose extra write is dropped, and are proved
equivalent with the multipliers read as black boxes (``make mutants
MUTANTS='M68 M69 M70 M71 M72 M73'``). The units are not yet in a two-die test
or a proof. In the receive unit, a checked pointer that ignores the epochs, a
MAC compare that always matches, MAC slots whose counter bits are not
compared, a retirement that does not wait for the old set's epochs, a check
that takes the GHASH of key set 0 for every stream, a counter step without
carries between its 16-bit chunks and a flit pipeline that a link reset does
not empty, each planted by hand in a copy, failed ``crypt_rx``. Eight mutant
rows (``M95`` to ``M102``) were drawn from the receive unit's lines. Six are
caught by ``crypt_rx``, and ``M95`` and ``M99`` are proved equivalent (``make
mutants MUTANTS='--all M95 M96 M97 M98 M99 M100 M101 M102'``).
The unit is not in ``dv/mutants/enabled.txt``, so continuous integration does
not run these rows.

The register file of the crypto build is tested by the register testbench
built with ``CRYPTO`` of 1 (``regs_crypto``, ``regs_crypto_533``,
``regs_crypto_reset_reads`` and ``regs_crypto_x128``, the last with two
modules). Beside every check of the other builds, the bench reads the crypto
registers and the 144 words of the key window at reset, checks the crypto
settings in the link domain after each write, after a link reset and at a
retrain pulse, switch requests with their strobes, merges, the partner's
request and both resets, every field of the status and key-valid mirror
with its delay, the two counters with their clear and saturation, causes 16
to 19 with their byte strobe, and unmapped words 9 to 15 of every set. A
model of the key engine checks every commit against the words written, in
the order of the word 8 writes: every set once, byte strobes, words 0 to 7
without word 8, a commit of word 8 alone after a set was handed on, six
commits held until the engine is ready, twelve back to back with busy gaps
of up to 60 link clocks, remote writes to the window, a link reset with one
commit held and one queued, and a commit in the first cycle after a
sideband reset. The benches of the other builds access every crypto address
and find it unmapped. All eleven ``regs*`` tests pass on this tree (``make
test TESTS='regs.*'``). A queue that hands on the newest set first, a commit
dropped without ready, remote writes reaching the key window, word indices
swapped in pairs, epochs counted from integrity failures, ``CTR_MAX`` recorded
from ``SET_HELD``, ``CTR_MAX`` read from the integrity bits, staged words
kept after a commit, causes 16 to 19 cleared without their strobe, switch
toggles taken as new after a reset and crypto settings passed on before the
second mirror, each planted by hand, failed ``regs_crypto`` or its
assertions. The new lines are not yet in a coverage run or a mutant row.

Crypto send side
================

The crypto build of the send unit (``rd2d_flit_tx`` with ``CRYPTO`` of 1)
and the crypt bits of the replay buffer (``rd2d_retry`` with ``CRYPTO`` of
1) are tested in their own unit benches. ``rd2d_top`` does not yet
instantiate either unit with ``CRYPTO`` of 1, so no two-die test covers them.

The packer bench drives the queue heads of every channel, with stream beats
of streams 1 to 3, random credit returns and a random ready from the send
unit. A model in the bench takes every flit in packing order and checks it
against the rules of "Crypto build" in the Raritan-D2D interface. The
packer's own sequence number, exchange counters and counter-maximum flags
are compared with the model at every clock.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``flit_tx_crypt``, ``flit_tx_crypt_x32``
     - Epoch length taken at the first flit (``EPOCH`` 0 to 40, changed at
       random), ``eend`` by count and by a flit without a message, member,
       first and index of the record, and a flit at every advance while an
       epoch is open or waits for its MAC. MAC slots exactly in flit s + 12,
       first in the flit, one per stream that carried a secure slot, in
       stream order, with counter bits 23:0 and a zero MAC, and no other MAC
       slot. One named stream per flit, ``sstream``, ``kset0`` and
       ``ksetn``, and the data of every stream beat. No new message of a
       stream held by an invalid key set or by its counter maximum, and no
       secure slot at the maximum. Counters per stream, their advance at an
       epoch end and at a link reset, the key switch only between epochs
       and the restart at 0, the drain, the bypass, and the header bits
       94:90 of DATA and REPLAY flits. The setting of every flit, which a
       pending remainder keeps, against the receiver's view from the number
       that the packer announces for a change, every remainder under the
       setting of its beat's first part, and only the MAC slots and a
       remainder in a flit packed during a drain or a setting change
   * - ``flit_tx_crypt_straddle``
     - The same checks over 100 retrains that change ``SECURE`` at random
       under saturated traffic, each stream made secure with a valid
       transmit set or with none. It fails unless a remainder is pending at
       retrains that make its stream secure without a key, secure with a
       key and clear, with a replay and a key switch pending
   * - ``retry_crypt`` (and every ``retry`` test)
     - The crypto build of the replay buffer beside the plain one on the
       same inputs: every other output equal, the crypt bits of each DATA
       and REPLAY body those packed with its flit, zero for IDLE, and none
       from the plain build

The transmit counters cannot be written, so the bench forces them to within
60 of their maximum in one phase, which brings every stream to its hold and
a key switch out of it. The packer bench fails unless empty ending flits,
fillers, MAC flits with a remainder, leads of 11 or 12 slots, switches,
holds by key and by counter, counter-maximum events, drains and flits of
every stream all occur. It does not check that a flit holds every eligible
message, nor the content of AXI slots. Those are checked with ``CRYPTO`` of
0 by ``flit_tx_x64`` and the other ``flit_tx`` tests.

All four tests pass (``make test TESTS='flit_tx_crypt.* retry_crypt'``),
and the three packer tests also with seeds 2 to 9 (``dv/run_tests.py
--seeds``). Rebuilt with Verilator (``make coverage TESTS='flit_tx_crypt.*
retry_crypt'``), they reach every line and branch of ``rd2d_flit_tx_epoch``
and ``rd2d_retry``, and all lines and 129 of 132 branches of
``rd2d_flit_tx_pack``. The missed branches are the ``CRYPTO`` 0 arm of the
lead and two arms of the function that names a picked beat's channel.

With seed 1, ``flit_tx_crypt`` packs 33,692 member flits, ends 4,527 epochs
by count and 750 by a flit without a message, and sends 11,414 MAC slots in
5,139 flits, 200 of them with a lead of 11 or 12 slots. With seed 3,
``flit_tx_crypt_straddle`` finds a remainder pending at 24 of its 100
retrains, 4 of which make the remainder's stream secure without a key, 4
secure with a key and 5 clear. Each of these faults, planted by hand, failed
``flit_tx_crypt``: MAC counter bits taken from the next entry, a MAC slot
count not loaded a flit ahead, no end of an epoch on a flit without a
message, a second stream beat of another stream, stream 0 never held, a
switch inside an epoch, no drain, no flit while only a MAC waits, no counter
advance at a link reset, no stream check against a straddling beat, each of
the three request limits behind a long lead, and no beat hold one short of
the counter maximum. A new ``SECURE`` taken while a remainder is pending
failed ``flit_tx_crypt`` and ``flit_tx_crypt_straddle``, and a flit packed
during a drain with more than its remainder failed
``flit_tx_crypt_straddle`` and the packer's assertion ``a_remainder_alone``.
A stored crypt field read from the body register instead of the buffer
failed ``retry_crypt``.

With ``CRYPTO`` of 0 the send unit and the replay buffer were proved
equivalent, once and outside any make target, to the synthesized netlists of
the tree before the crypto changes, with the new inputs tied off and the new
outputs left out. The equivalence checker compared them with registers free
and the reference's unknown values as don't-cares.

Synthesized with ``CRYPTO`` of 1 at the slow corner (``make
synth-crypt-build``), the send unit has 74,891 cells and 10,318 registers and
meets the link clock with 28 ps, on a path from the W queue's valid to the
flit register, and the replay buffer meets it with 182 ps.

Crypto training and sideband
============================

The sequencer tests of the crypto build run two dies of ``rd2d_train_seq``
and ``rd2d_sideband`` back to back, as the other sequencer tests do, with
``CRYPTO`` set on both dies or on die 0 only. The testbench drives each
die's settings, transmit counters (a different value in each half), active
transmit sets, key-valid flags and next sequence numbers, and stands in for
the receive side of the key engine: a counter exchange with the failure bit
clears every flag of its stream on that die, and one with the partner's flag
clear clears the stream's receive flags. Every ``SBM_CRYPT`` and ``SBM_CTR``
is checked against the inputs of its die when the sequencer offers it, every
high half must follow its low half, and every delivered exchange must equal
what the partner sent last for that stream and stack. Neither message may go
to a partner without the crypto build.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Checks
   * - ``train_seq_crypto``, ``train_seq_crypto_init``,
       ``train_seq_bond_crypto``
     - no secure stream at link-layer init, then a stream made secure at a
       retrain, a fabric reset, a changed ``SECURE`` and ``REG_CRYPT_MATCH``
       at a retrain, a changed ``EPOCH`` on die 0 alone at a retrain,
       differing ``SECURE`` fields at a retrain, an integrity failure on
       die 0, and fresh keys with a software retrain out of ``TS_FAILED``
     - the bypass from link-layer init, one exchange per stream and stack at
       each link-layer init and none at a retrain, ``SET_HELD`` and its
       event at both held retrains with the last agreed setting kept, the
       change of ``SECURE`` announced once to every stack with the
       partner's sequence numbers, one drain pulse on each die whose own
       settings changed and no announcement for ``EPOCH`` alone, the link
       reset on both dies and fresh capabilities after the integrity
       failure, the failure bit in exactly one exchange, reason 7/2 from
       both dies until the keys are loaded again, and no failure bit after
       that
   * - ``train_seq_crypto_mismatch``
     - ``SECURE`` differs between the dies at link-layer init
     - every ``SBM_FAIL`` of either die carries reason 7/1 except the final
       one, which carries reason 0, and the bypass stays on
   * - ``train_seq_crypto_no_key``
     - the receive set that die 0 names is invalid at die 1, then die 0's
       active transmit set is invalid, then a clear stream has no key
     - reason 7/2 from the die without the key in both cases, and link-up
       when only the clear stream lacks a key
   * - ``train_seq_crypto_other_build``
     - die 1 is built without the crypto units
     - die 0 fails every attempt with reason 7/3 and sends neither new code
   * - ``sideband_crypto``
     - the sideband unit test with both codes among the training codes
     - every code from 0x10 to 0x19 is delivered on both dies with its
       payload, under frame loss, bit flips and resets

The bonded variant runs the first case with two stacks, so each link-layer
init exchanges sixteen counters each way. All seven tests pass on their
listed seeds (``make test TESTS='train_seq_.*crypto.* sideband_crypto'``),
and every sequencer and sideband test of the other builds still passes
(``make test TESTS='train_seq.* sideband.*'``). The training proofs
hold for the x64 crypto build too (``make proof-rd2d_train_seq_crypto``).
Rebuilt with Verilator (``make coverage TESTS='train_seq_.*crypto.*
sideband_crypto'``), the seven tests pass and reach all 65 lines and 42
branches of ``rd2d_train_seq_crypt``, and 71 of 71 lines and 51 of 52
branches changed in the sequencer and sideband. The branch missed is the
crypto reason of a failure with another reason, which these tests never
raise. The subset alone does not reach the coverage target of the whole
design, so that run ends short.
Six mutant rows were drawn from the lines that the crypto build changed in
the sequencer (``M74`` to ``M79``), and ``train_seq_crypto`` catches all
six (``make mutants MUTANTS='M74 M75 M76 M77 M78 M79'``). The existing rows
of the sequencer and sideband were moved to their new lines, and those run
again (``M06``, ``M12``, ``M18``, ``M23``, ``M36`` to ``M38``, ``M43``,
``M47``, ``M49``) are still caught, ``M14`` and ``M25`` still proved and
``M27`` and ``M44`` proved again once the crypto message data was left out
of their miters.
No two-die test of the top runs the crypto build, because the top does not
yet place the crypto units.

At the slow corner the sequencer with ``CRYPTO`` of 1 has 5,731 cells and
1,278 registers and meets the link clock with +135 ps, and the sideband
meets the link clock with +996 ps and the sideband clock with +3,770 ps
(``make synth-crypt-build``). With ``CRYPTO`` of 0 the sequencer keeps the
807 registers of the tree before it, with 3,944 cells against 3,771 and
+159 ps against +295 ps on the link clock (the sequencer step of ``make
synth``). Its worst path then runs from the deskew done input to the step
timer.

Crypto receive path
===================

``rd2d_flit_rx`` with ``CRYPTO`` of 1 is tested by the flit receiver bench in
a crypto mode (``dv/unit/flit_rx/tb_flit_rx_crypto.f``), in which the bench
stands in for the receive crypto unit. The sender encrypts the slots of
every DATA and REPLAY flit with a pad drawn from its sequence number, so the
CRC covers the ciphertext and an entry unpacked from the arriving flit
rather than from the plaintext is read as wrong. The bench decrypts each
flit offered on ``o_acc_*`` and returns it on ``i_plain_*`` a fixed number
of link clocks later, 4 to 20, drawn from the seed. It divides the accepted
flits into epochs of 1 to 8 flits, ends an epoch that has had no accept for
24 link clocks, and advances ``i_checked_seq`` to the end of each epoch
after a random wait, in order and never past an accepted flit. One wait in
ten is 30 to 90 link clocks, and one epoch per run is held for 700 link
clocks, longer than the 512 link clocks that a 9-bit stamp tells apart. Flit errors,
replays, forced drops, full buffers, x32 pacing, a link reset and a reset of
the unit follow the plain test. In deterministic mode (``OFFSET`` of 64) the
MARKER is sent on a quiet link with D below 8, because D changes only in a
training.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - accepted flit
     - offered on ``o_acc_*`` in the clock of its accept, header and slots
       equal to the flit received, and nothing offered otherwise
   * - commit
     - every clock, each channel's commit pointer equals the end position of
       the flits committed so far, and a flit commits in the clock after
       the last of its commit cycle (deterministic mode only), its check,
       its writes becoming visible (3 clocks after its plaintext) and the
       commit of the flit before it
   * - late flits
     - in deterministic mode ``o_ev_late`` pulses with the commit of every
       REPLAY flit and of every flit that commits after its commit cycle,
       and never otherwise. Low-latency mode counts none
   * - entries
     - each read in order, once, and equal to the message sent, and no
       write lands on an unread entry
   * - free-space gate
     - never met, because every plaintext flit holds credit

.. list-table::
   :header-rows: 1

   * - Test
     - Mode
   * - ``flit_rx_crypto``
     - crypto path, low-latency mode
   * - ``flit_rx_crypto_det``
     - crypto path, deterministic mode
   * - ``flit_rx_crypto_off``
     - crypto build with ``i_crypt_on`` low, and every check of the plain
       test
   * - ``flit_rx_release_crypto``
     - the release queue alone in its crypto path, both modes

``flit_rx_release_crypto`` drives the release queue with accepts at up to
one per clock, the write of each flit a fixed 3 to 22 clocks after its
accept and the checked pointer as above, without the credit limit of the
receiver. It retrains with flits still held, so that ``OFFSET`` and D
change within a few clocks of the last accept, holds one epoch for 700
clocks, fills the queue to 252 flits at an ``OFFSET`` of 255, runs the waits
of 0 to 5 clocks and low-latency mode, and resets the link with about 200
flits held. Its model gives every commit pointer and late event by the rule
of the commit table above.

The four tests pass with their listed seeds. ``flit_rx_crypto``,
``flit_rx_crypto_det`` and ``flit_rx_release_crypto`` also pass with seeds
1 to 20, and ``flit_rx_crypto_off`` with seeds 1 to 13 (``make test`` with
``--seeds``). With its seed ``flit_rx_crypto_det`` commits 1,568 flits on
time and 8,544 late, among them 299 that wait for their check alone and 18
for their writes alone (``make test TESTS=flit_rx_crypto_det``). Rebuilt
with Verilator (``make coverage TESTS='flit_rx_crypto flit_rx_crypto_det
flit_rx_crypto_off flit_rx_release_crypto flit_rx flit_rx_release
flit_rx_lock'``), the seven tests pass and reach every line and branch of
``rd2d_flit_rx`` and ``rd2d_flit_rx_release``.

The receiver bench was seen to fail with the check of the release queue
forced true, with the unpack taken from the arriving ciphertext, and with a
release queue that kept each flit's commit cycle as a stamp, which held the
epoch of 700 link clocks too long. ``flit_rx_release_crypto`` failed with a
window tap that followed ``OFFSET`` and D while flits were held, and it
found a late event counted for a flit that a link reset discarded. Both
were corrected. The existing ``flit_rx``, ``flit_rx_release`` and
``flit_rx_lock`` tests and ``top_traffic``, ``top_flit_errors`` and
``top_sat_w`` pass on this tree, and the mutant rows of the two files
(``M21``, ``M33``, ``M34`` and ``M53``) give the results listed for them.
Eleven rows (``M80``, ``M81`` and ``M82`` to ``M90``) were drawn from the
lines that the crypto path added or changed, with
``dv/mutants/units_crypt_rx.txt``. Eight are caught by
``flit_rx_crypto_det`` and three are proved equivalent (``make mutants
MUTANTS='--all M80 M81 M82 M83 M84 M85 M86 M87 M88 M89 M90'``). A
twelfth row did not build and left the table.

With ``CRYPTO`` of 0, and with ``CRYPTO`` of 1 and ``i_crypt_on`` low,
``rd2d_flit_rx`` was synthesized with its new inputs tied low and proved
equivalent to the unit of before the change by the equivalence checker,
with registers free. These two checks were run by hand, and no make target
repeats them.

Stream classes
==============

In the crypto build the protocol unit classifies each outbound stream packet
by the TDEST of its first beat, and every beat of the packet carries that
stream in ``s_beat_t.stream`` to the send queues of every stack. The
matchers cross from the link clock through a bundle. After a fabric reset
the stream input takes no beat until the first word has crossed, so that no
packet is classified by a reset value that the link domain has already
replaced.

The protocol testbench checks the stream of every S entry that a stack's
link pops from its send queue against its own model of the two matchers.
The model reads the matchers as the link domain drives them. A first beat
taken within 12 link clocks plus 16 fabric clocks of a change may also take
any value replaced in that time, which covers one crossing of the bundle,
and a reset of the link domain holds that time open until it ends. Every
later beat of the packet must carry the stream of its first beat. In the
crypto build the bench draws the TDEST of each first beat from a short list
or at random and changes the TDEST inside half of the packets. Each matcher
is drawn as the reset value, as one that takes every TDEST, as an exact
value, as a low-nibble value, as a sparse mask, or with a value bit outside
its mask. The matchers change at random while the link is not active and
return to the reset value while the link domain is in reset. The first
6,000 fabric clocks run on the reset value, in which every beat must be in
stream 1. The run fails unless every stack sends all three streams, at
least four changes are made, and some beat inside a packet has a TDEST that
would classify elsewhere. Without the crypto build every beat must carry
stream 0, which the existing ``proto`` tests now check.

.. list-table::
   :header-rows: 1

   * - Test
     - Stacks and link clock
     - Beats in streams 1, 2 and 3
     - Matcher changes
     - Beats with another class inside a packet
     - Latest crossing after a change
   * - ``proto_crypto``
     - one, 500 MHz
     - 10,076, 1,893 and 1,570
     - 120
     - 1,322
     - 26.4 ns
   * - ``proto_crypto_slow_link``
     - one, 267 MHz, random start state
     - 8,226, 3,358 and 1,885
     - 82
     - 2,824
     - 35.5 ns
   * - ``proto_x2_crypto``
     - two, 500 MHz, random start state
     - 10,028, 1,829 and 1,469
     - 120
     - 1,279
     - 26.4 ns
   * - ``proto_x2_crypto_slow_link``
     - two, 267 MHz
     - 7,413, 3,408 and 1,786
     - 82
     - 2,741
     - 35.5 ns

All four pass on their listed seeds (``make test TESTS='proto_crypto.*
proto_x2_crypto.*'``), and before the first change every beat was in
stream 1 (2,173 to 2,427 beats per test). With seeds 1 to 7 (``--seeds``)
25 of the 28 runs pass. ``proto_x2_crypto`` and
``proto_x2_crypto_slow_link`` with seed 4 and ``proto_crypto`` with seed 5
fail the bench's check that some link loss closed an inbound stream packet,
because none of their three losses met an open one. No run of the seven
seeds found a stream in a class the model did not allow. A classification of each beat by
its own TDEST, matcher 3 tried before matcher 2, a class reloaded on every
beat and a matcher that ignores its mask, each planted by hand, failed
``proto_crypto`` and ``proto_x2_crypto``. A stream input that does not wait
for the first crossing after a fabric reset passed both, because the link
reset that follows a fabric reset keeps the port closed for longer than
one crossing in this bench. A non-zero stream in the build without crypto
failed ``proto`` and ``proto_x2`` on the unit's assertion. The processes
that the crypto build adds stand at the end of the bench, and ``proto``,
``proto_x2``, ``proto_slow_link``, ``proto_x2_slow_link``, ``proto_init``
and ``proto_x2_init`` end with the same counts as on the tree before the
change, except that the merge-hold totals of ``proto_x2_slow_link`` and
``proto_x2_init`` are one lower, because the bench's merge-hold model now
also restarts while the link is reset. The clocks in which the unit's count
is compared are the same. Four mutant rows were drawn from the changed lines (``M91`` to
``M94``). Three are caught by ``proto_crypto``, and ``M94``, which holds the
stream input closed in the build without crypto, is caught by ``proto``
(``make mutants MUTANTS='M91 M92 M93 M94'``). Rebuilt with Verilator
(``dv/coverage/run.py --by-file`` with ``proto``, ``proto_x2`` and the four
tests above), all six pass, ``rd2d_proto_stream`` reaches 17 of 17 lines and
26 of 26 branches, and ``rd2d_proto`` 9 of 9 lines and 10 of 10 branches.

The unit without crypto, with the unread matcher port tied to its reset
value, was proved equal by the equivalence checker to the synthesized unit
of the tree before the change, with one stack and with two, in the setting
that the layout uses for its routed netlists. The proof lets an x of the
reference take any value, does not look for glitches, and compares the RAM
macros at their pins.

``crypt_tx`` and ``crypt_tx_stack0`` pass on this tree (``make test
TESTS='crypt_tx.*'``), and ``crypt_tx`` also passes with seeds 2 to 5
(``python3 dv/run_tests.py --seeds 2,3,4,5 crypt_tx``). With its seed
``crypt_tx`` checks 14,890 flits in 1,236 epochs (245 of one flit and
123 of 32), 63,328 secure and 94,244 clear slots, 1,541 MAC slots (47
one-flit epochs against AES-256-GCM), 592 key switches, 133 changes of the
secure streams inside an epoch and 24 long stops, and drops 88 flits at its
20 clears. A J0 counter block of 3 in place of 1,
a key set taken from the last named flit whatever the counter, the stack
bit of the IV held at 0 or at 1, a ready that ignores the flits in flight
and an output FIFO one entry short, each planted by hand, failed
``crypt_tx`` or ``crypt_tx_stack0``. Rebuilt with Verilator (``make
coverage TESTS=crypt_tx``), ``crypt_tx`` passes and reaches all 67 lines
and 44 branches of ``rd2d_crypt_tx`` and all 28 lines and 14 branches of its
MAC sub-unit. No mutant rows were drawn from the send unit.

Crypto build
============

The crypto build runs on the two-die testbench from three file lists, each
of which sets ``CRYPTO`` to 1 and adds the crypto units and the crypto
scoreboard: ``dv/top/tb_top_crypt.f`` (x64), ``dv/top/tb_top_crypt_x128.f``
(bonded) and ``dv/top/tb_top_crypt_mixed.f``, in which die B is built with
``CRYPTO`` of 0. The other file lists build the bench exactly as before, with
no crypto code in it.

Software sequences
------------------

The bench writes ``REG_CRYPT_CFG`` and ``REG_CRYPT_MATCH`` while the link
domain is still in reset, so that the first training captures them, and loads
set 0 of every stream on both dies as soon as the link domain is up. Each set
takes a fresh random key and fixed field, is written as words 0 to 8, and
must read valid in ``REG_CRYPT_KEYVALID`` within 2,000 link clocks. A key
switch follows the procedure of the specification (the partner's free
receive set, then the idle transmit set, then ``REG_CRYPT_CTRL``) and waits
for ``SWITCH_PENDING`` to clear. After a reset or an integrity failure the
bench loads a fresh key wherever a transmit set in use has lost its flag, and
gives a receive set that lost its flag the key of the transmit set that kept
it. The matchers spread the four TDEST values of the random workload over
streams 1 to 3.

Crypto scoreboard
-----------------

The scoreboard (``dv/tb/rd2d_crypt_monitor.svh``) takes every DATA and REPLAY
flit from the PHY model's transmit monitor, before any injected fault, and
follows the settings, counters and key sets of each sending die and link
stack from the flits themselves and from ``SBM_CRYPT`` and ``SBM_CTR`` on the
sideband. It checks:

* the epoch rules: ``eend`` in the ``EPOCH``-th flit, an early end only on a
  flit without a message, bits 94:90 zero outside an epoch and in the
  bypass, ``sstream``, ``kset0`` and ``ksetn`` against the setting in use,
  and no key-set change inside an epoch;
* the plaintext of every secure slot, decrypted with AES-256 in counter mode
  under the key that software loaded, against the transfers that the
  reference model holds for the sender. After a link reset the model no
  longer holds the B and R answers to requests from before it, although the
  sender can still send them until its own link layer resets. Each of these
  is accepted once in that window, and the reference scoreboard fails the
  test if one reaches a fabric port;
* the MAC slots of flit ``s + 12``, their order and position, stream,
  counter bits and MAC, against a GHASH computed with the model of the Crypto
  units section, and no MAC slot in any other flit;
* every REPLAY flit against its DATA flit (sequence number, tags, bits 94:90
  and slots);
* at each setting change, from the sequence number that ``SBM_CRYPT``
  announces: that the announced flit holds no remainder of a beat begun
  before it, and that a flit just before it holding only MAC slots and a
  remainder carries that remainder under the old setting (in clear, with no
  key set, when the old setting had its stream clear);
* that no counter block is used twice under one key and fixed field, over
  the whole test, across retrains, link resets and resets of either die,
  and that a counter exchange never goes below a counter already used.

Before its first flit it checks its counter blocks and GHASH against
AES-256-GCM on a one-flit epoch. Once a ciphertext bit has been flipped on
the wire, the data of every beat of that epoch and of later epochs until the
link resets is handed to the reference scoreboard, which fails the test if
such a beat reaches a fabric port. In deterministic mode the launch log of
the PHY model holds the plaintext, so the existing release checks apply.

Crypto tests
------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it runs
   * - ``top_crypt_linkup``, ``top_crypt_traffic``, ``top_crypt_bypass``
     - link-up with every stream secure, with light traffic and with
       traffic under backpressure, and with no stream secure (bypass)
   * - ``top_crypt_regs``
     - every set of both sides, keys and ``REG_CRYPT_CTRL`` read as zero, a
       refused commit, settings read back
   * - ``top_crypt_flit_errors``, ``top_crypt_retrain``
     - flit errors at 5e-3, and a retrain under secure traffic
   * - ``top_crypt_latency``, ``top_crypt_latency_bypass``
     - adapter latency at ``EPOCH`` 1, zero skew, against 56 link clocks
       with every stream secure and 16 with none
   * - ``top_crypt_det_latency``
     - identical latency over 20 retrains in deterministic mode with every
       stream secure, at ``OFFSET`` 128
   * - ``top_crypt_efficiency``, ``_det``, ``_err``, ``_err_det``
     - raw-byte efficiency with every stream secure on transfers of 2 to 32
       beats (256 B to 4 KiB), against 85% and, at a flit error rate of
       1e-3, 78%, in both latency modes
   * - ``top_crypt_efficiency_256b``
     - DR19: the same at ``EPOCH`` 32 on 256-byte transfers, against 85%
   * - ``top_crypt_mac_replay``
     - DR16: four flits with MAC slots dropped and replayed at a flit error
       rate of 1e-3, no integrity failure, efficiency against 78%
   * - ``top_crypt_switch``, ``_det``, ``_replay``
     - two key switches of every stream on both dies under saturated
       traffic, in low-latency and deterministic mode and with replays in
       flight
   * - ``top_crypt_epoch_early``
     - ``EPOCH`` 32 with single transfers, so that epochs end early, then
       full queues
   * - ``top_crypt_cipher_flip``
     - a ciphertext bit flipped with the CRC made good: nothing of the epoch
       reaches a fabric port, ``REG_CNT_INTEGRITY``, ``INTEGRITY`` and its
       cause, the link reset with every outstanding transaction completed
       once, the link down with crypto reason 2 until fresh keys
   * - ``top_crypt_retrain_saturated``
     - DR17: three retrains at saturation, each right after a key switch
       request, with no transfer lost
   * - ``top_crypt_secure_change``
     - DR17: ``SECURE`` changed at retrains under traffic from 0001 to 0011,
       to 0000 and to 0100
   * - ``top_crypt_set_held``
     - a retrain that would end the bypass keeps the settings, ``SET_HELD``
   * - ``top_crypt_link_domain_reset``, ``top_crypt_partner_reset``
     - DR18: a link-domain reset of die A, and a reset of die B's link and
       sideband domains, under secure traffic, the link down with crypto
       reason 2 until fresh keys
   * - ``top_crypt_settings_differ``, ``top_crypt_other_build``
     - ``SECURE`` that differs at link-layer init (crypto reason 1), and a
       partner without the crypto build (crypto reason 3)
   * - ``top_crypt_every_epoch``
     - DR20: saturated secure traffic at every ``EPOCH`` from 1 to 32, under
       the Gray-step assertions of every crossing
   * - ``top_crypt_bond_linkup``, ``top_crypt_bond_traffic``,
       ``top_crypt_bond_flit_errors``
     - the link-up, traffic and flit-error tests above on the bonded crypto
       build
   * - ``top_crypt_rx_depth``
     - with no stream secure, the ``SBM_CAPS`` depth fields of both dies, the
       stream beats that die A sends on its initial S credit into die B's
       closed stream output, and 60 one-beat writes into die B's manager
       port with AW and W ready low
   * - ``top_crypt_straddle_hold``
     - at x32 with stream 0 secure, stream 1 made secure at a retrain before
       its keys are loaded while one of its beats straddles the retrain: no
       integrity failure, stream 1 held until its keys are loaded on both
       dies, then delivered

After an integrity failure or a reset the tests load fresh keys in the order
of "Link reset and counter exchange" in the Raritan-D2D interface, reading the
partner's ``REG_CRYPT_KEYVALID`` through the remote-access window. A die
found in ``TS_FAILED`` once the keys are in is asked to retrain, and at
link-up ``REG_CRYPT_KEYVALID`` of each die must show exactly the sets loaded.

Each crypto test was run once on its listed seed on the tree that wires the
crypto units into ``rd2d_top`` (``make test``). 24 of the 31 pass, with the
crypto scoreboard's decryption, MAC, replay and counter-block checks on every
flit: ``top_crypt_linkup``, for example, decrypted 6,511 secure slots and
checked 123 MAC slots in 70 epochs with no error. The figures are in the
README, and the tests that fail are listed with their cases under Failing
tests in the Known issues document. With the 128-entry W, R and S receive
buffers ``top_crypt_efficiency_det`` and ``top_crypt_efficiency_err_det``
pass as well, at 90.7% each way, and 86.1% (A to B) and 86.9% (B to A) at
a flit error rate of 1e-3 (``make test``).
``top_crypt_rx_depth`` and ``top_crypt_straddle_hold`` were added after
that run. The first fails on its listed seed on this tree, and the second
passes on its listed seed and on seeds 1 and 2 (``make test``). The second
retries its retrain up to four times until a stream-1 beat straddles it, and
fails when none does. The scoreboard takes a straddle from the flit just before the
announced one when that flit holds only MAC slots and a stream-1 remainder.
A flit packed before the retrain can look the same when nothing else was
eligible, and flits packed but not yet sent before the retrain go out as
DATA after it, so the scoreboard cannot tell the two apart for certain.

The coverage build of ``dv/top/tb_top_crypt.f`` took 2,443 s with one build
job (``python3 dv/coverage/run.py --build-jobs 1 top_crypt_linkup``), and
``top_crypt_linkup`` failed there, because the crypto units were not yet
wired into ``rd2d_top``. No crypto bench has run in the coverage build since.
With two build jobs the compiler was stopped for lack of memory on the
testbench's 55.6 MB C++ file while the machine was shared. The bonded and
mixed crypto benches were not built for coverage.

Coverage
========

``make coverage`` rebuilds every testbench of ``dv/tests.txt`` with Verilator
and runs every test with its own seed and plusargs, except those that
``dv/coverage/skipped_tests.txt`` lists with their reasons. A test marked
``init=`` starts from random register values (``+verilator+rand+reset+2``).
Verilator reads the disable condition of an assertion before the register
updates of the same clock edge, where the simulator reads it after them. A
check whose reset is driven by a register (the link side of the protocol
unit) therefore starts only once that reset has been seen low at a clock
edge, which the simulation-only primitive ``rd2d_reset_seen`` records,
because before that edge the reset holds its random start value. Every
other reset of the testbenches is driven low from time zero, so no
testbench holds its assertions off at start.
Verilator also evaluates the index of a compound assignment (``x[i] ^= 1``)
once for the read and again for the write, so a random index is drawn into a
variable before the flip in every fault injector of the testbenches.
Verilator 5.052 also shares the local variables of an automatic task between
its forked calls, so a per-die watcher of the two-die bench reads its ports
through the environment on every edge, not through a task local. The regs and sideband benches read every status and counter register in the
first cycle after a sideband, a link and a whole-die reset
(``regs_reset_reads``, ``regs_reset_reads_533``, ``sideband_reset_reads``),
so a register that shows its random start value fails there. The
databases of all tests are merged, and points of the same source are merged
over the two dies, the parameter sets and the unit testbenches. The line
figure counts the source lines that Verilator's line points span, and the
branch figure counts the arms of every ``if``, ``case`` and ``?:``. Both
count the files of ``rtl/`` only, and each must reach 90%. The target fails
when a figure is short, a cover point is missed, a testbench does not build
or a test fails under Verilator. A test fails when it exits with an error,
prints an error message or writes no database. A missed cover point that
the known issues list by name is reported and does not fail the target, and
so is a failing test whose every error holds a message that its known-issue
item names. The merged database and annotated sources are left in
``build/coverage``.

``dv/coverage/exclusions.txt`` takes lines out of the figures, each rule with
its reason. It excludes the assertion sections (``ifndef SYNTHESIS``), whose
failure actions no passing test reaches, the constant functions of the CRC
unit and the GHASH multiplier, which are evaluated at elaboration, and the
empty default of the bonded address decode of the register file. That line
is found by its text after an anchor line, and the run stops with an error
when the anchor or the line is not there, so the rule cannot move onto
another line.

The last complete run is the coverage half of ``make regress``, whose
figures are given under Continuous integration below. The fourteen tests
that failed only in the coverage build before were each traced to a cause
and fixed: a test that compared a counter with a never-assigned link-up
count (``top_regs``, ``top_remote``), reads of the drop count before it had
crossed to the register file (``top_failed_lanes``,
``top_failed_sideband``), a commit-bound check read at a clock where the
receive buffers no longer take commits (the nine fabric-domain reset runs),
and a remote-access test that failed a timeout the sideband allows under
loss (``sideband_x_init``). Reads of status and counters after a link-domain
reset alone returned values from before the reset, and the mirror crossings
could hand over a word in mid-change during their own reset. Both were design
faults and are fixed. The points were written as covergroups before, whose
bins the coverage build was seen to miscount, and a generate loop of cover
properties merges its points there.

The cover points are in ``dv/coverage/rd2d_cov.sv``, bound into every
``rd2d_top`` and ``rd2d_flit_tx_credit`` of the two-die testbench. A bin
counts when it is hit on either die.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Cover point
     - Hit when
   * - training states
     - each of the 13 states of ``train_state_e`` is entered
   * - failure causes
     - ``SBM_FAIL`` is sent with each reason (timeout, clock calibration,
       lane map, echo mismatch), with and without the final flag
   * - rate and width
     - the link enters ``TS_ACTIVE`` at each of the four rates, and with
       each of x64, lower x32 and upper x32 in each direction
   * - flit kinds
     - a flit of each kind is received with a good CRC
   * - slot tags
     - a packed flit carries each of the 13 slot tags
   * - replay cases
     - a NAK is sent, a NAK is received, the replay timer expires, and a
       good flit arrives 1 to 64 sequence numbers behind the expected one
   * - credits
     - the available credit of each of the six channels reaches zero after
       it was loaded
   * - resets
     - the link, fabric and sideband resets are each asserted alone while
       the link is active
   * - drift
     - a lane code moves from 63 to 0 and from 0 to 63 while the link is
       active
   * - late flits
     - a late flit is counted in deterministic mode
   * - bonded build
     - each placement code is in use at link-up in each direction, both
       stacks share an x64 or an x32 module, split stacks run at different
       widths, the D check passes split and shared, ``SBM_FAIL`` is sent with
       reasons 5 and 6, a forced drop happens split and shared, a retrain
       moves the stacks onto one module and back, a deal or merge turn holds
       its channel, a link reset brings a turn back from stack 1, and an
       entry held by the merge is counted in deterministic mode

Run time
--------

The coverage benches are compiled with ``OPT_FAST=-O2``, except the bonded
build's, which take ``-O1``, and the mixed bench's, which takes ``-O0``
because it runs one short test. At ``-O0`` the mixed bench was built in
1,117 s of processor time and ran ``top_bond_other_build`` in 271 s, which
hit ``c_fail_build`` (``dv/coverage/run.py``, shared machine). Its build at
``-O1`` was not measured alone, but it holds the bonded top and an x64 top,
so it is larger than the bonded bench. The bonded top splits into dozens of files that
each hold one function of some 18,000 lines, and at ``-O2`` each took 10 to
16 minutes to compile. At ``-O1`` the bonded two-die bench was built in
2,086 s of processor time, and ``top_bond_linkup`` ran in 138 s. The initial blocks
of the two-die testbench become one coroutine of 7.6 MB, which Verilator
cannot split over files, and ``dv/coverage/large_files.mk`` compiles every
such file over 4 MB without optimization, so the build does not wait minutes
on that one file. The coroutine runs only between test steps, and the design
code that takes the run time is optimized.

.. list-table:: Processor time of the two-die bench
   :header-rows: 1
   :widths: 40 20 20 20

   * - Item
     - ``-O0``
     - ``-O2``
     - Ratio
   * - ``top_reset_sideband_a``
     - 281 s
     - 32.9 s
     - 8.5
   * - ``top_rate_replay``
     - 1,768 s
     - 210 s
     - 8.4
   * - compile of the 7.6 MB coroutine
     - 59 s
     - over 400 s
     -

The ``-O0`` run times come from a continuous-integration run and the ``-O2``
ones from a machine loaded about six times over, where the same ``-O0`` test
read 350 s, so the true ratio is nearer 10. The two builds printed the same
log for both tests.

Tests start longest first, in the order of ``dv/coverage/durations.txt``,
which holds the processor seconds of each test in the coverage build (now
from the last complete run at ``-O0``). A test that the table lacks starts
before all others.
``python3 dv/coverage/run.py --record`` writes the times of a run back into
the table, and should be run when tests are added or change length. Each test
may use 1,800 s of processor time, over five times the longest test at
``-O2``, and 7,200 s of wall-clock time. The first limit is on processor time
because a loaded machine can stretch a run several times over. A test stopped at either limit fails the run unless the known
issues list it.

At ``-O2`` the longest tests are ``top_drift`` (328 s) and the five
``top_det_latency`` tests (285 to 311 s), which took over 25 minutes each at
``-O0`` and were left out of the coverage run until then. No test is left out
now, and ``dv/coverage/skipped_tests.txt`` is kept for a test that must be.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 124 deliberate test bugs, one-line faults
drawn across the units, half in control logic. Rows whose lines were
rewritten or removed left the table, and later rows were drawn for the
release queue, the split sequencer, the lines that the bonded build added
or changed, the partner restart, the sideband's void and the subordinate
port's slot tables (``draw.py --changed``). ``make mutants`` applies each to
a copy of ``rtl/`` and runs its test, a unit test except where the unit's
bench cannot reach the line. The six rows of the void (``M119`` to ``M124``)
are each caught by a void test of the sideband bench, and the seven of the
slot tables (``M125`` to ``M131``) by ``proto_sub_random``. Thirteen rows are proved
equivalent by the eqy scripts beside the table and four by SymbiYosys miters, two of the whole sequencer, one of
the receiver and one of the check stage of the crypto receive unit. ``make
mutants`` runs all of them, and one row is waived with its reason in the
known issues.

The rows of the crypto units (``M54`` to ``M73``, drawn with
``dv/mutants/units_crypt.txt``) are in ``enabled.txt``. On this tree sixteen
were caught by the crypto unit tests, which continuous integration runs, and
four proved equivalent under ``make mutants``. The proof of ``M59`` takes
about 12 minutes of one core and that of ``M58`` a minute and a half.

Continuous integration
======================

``.ci/run`` installs its packages and runs its steps side by side under one
make jobserver with as many job slots as the machine has cores (``nproc``).
Each simulation, coverage build, proof and mutant takes a slot while it runs,
so a machine of two cores runs two jobs. The steps start longest first, the
coverage step and Verilator lint ahead of the rest, because the bench builds
and the lint runs are long serial jobs. Each step prints its
result and its time, the failing tests and the coverage figures follow, and
the run closes with a line of checks passed and failed, in which every test
counts once and every other step once.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - What it runs
   * - ``proof-NAME``
     - each proof of ``formal/`` on its own
   * - ``lint-verilator``, ``lint-slang``, ``elab``
     - lint and elaboration as under ``make lint`` and ``make elab``, less
       ``make lint-verilator-bonded-crypto``
   * - ``ci-mutants``
     - the rows of the enabled units that a test must catch, that is every
       row of ``make mutants`` without an eqy script or a miter
   * - ``ci-test``
     - the simulator subset of ``dv/tests.txt``
   * - ``ci-coverage``
     - the coverage subset in the coverage build, against the targets of
       ``make coverage`` less the cover points of
       ``dv/coverage/left_to_regress.txt``

The simulator subset holds every unit test (a testbench under ``dv/unit/``)
and the two-die tests marked ``# ci:`` in ``dv/tests.txt``, at least one for
each feature. The coverage subset holds the two-die tests marked ``# cov:``
whose bench is not named in ``dv/coverage/left_to_regress.txt``, and between
them they hit every cover point but those that the same list names. The list
holds the mixed-build bench of a bonded and an x64 die, whose build took
1,238 s of processor time in the six-core run below for one test
(``top_bond_other_build``, 228 s), and ``c_fail_build``, the one cover point
that only that test hits. The coverage step prints the missed points of the
list as left to ``make regress`` and fails on any other missed cover point.
Under ``make coverage`` and ``make regress`` the list does not apply, so
every bench is built and every cover point must be hit. A test is marked in
one subset only, because a test of the coverage subset already runs in
continuous integration with its checks, under Verilator. Each mark is
followed by the feature, the design review rows or the cover point that the
test stands for.
A new two-die test runs only under ``make regress`` until its line is marked.
``make ci-test``, ``make ci-coverage`` and ``make ci-mutants`` run one step
alone.

.. list-table:: Two-die tests of continuous integration
   :header-rows: 1
   :widths: 22 78

   * - Subset
     - Tests
   * - simulator, x64 build
     - ``top_linkup``, ``top_traffic``, ``top_flit_errors``,
       ``top_rxb_full``, ``top_hdr_change_crc``, ``top_sat_w``,
       ``top_sat_s``, ``top_sideband_loss``, ``top_latency``,
       ``top_efficiency``, ``top_drift_headroom``, ``top_repair``,
       ``top_regs``, ``top_degrade``, ``top_sideband_reset``,
       ``top_partner_reset``, ``top_remote``, ``top_fabric_reset``,
       ``top_reset_link_a``, ``top_fail_ports``, ``top_fail_settings``,
       ``top_det_link_reset``, ``top_traffic_macros``,
       ``top_restart_lost_step3``, ``top_restart_cut_step3`` and
       ``top_outstanding_held``
   * - simulator, bonded and crypto builds
     - ``top_bond_linkup``, ``top_bond_dead_m0``, ``top_bond_regs_x64`` and
       ``top_crypt_linkup``
   * - coverage build, x64
     - ``top_force_x32``, ``top_skew_rates``, ``top_failed_sideband``,
       ``top_fail_clk_cal``, ``top_fail_lane_map``, ``top_fail_echo``,
       ``top_b_credit_zero`` and ``top_reset_first_access``
   * - coverage build, bonded
     - ``top_bond_stack_errors_shared``, ``top_bond_module_drop``,
       ``top_bond_partner_reset``, ``top_bond_shared_x32`` and
       ``top_bond_d_unequal``

Every other two-die test (143 of 185) runs only under ``make regress``, in
both builds. These are the seed, rate, width and workload variants, the
figures of the bonded and crypto builds, and most crypto tests. The design
review rows whose two-die test is among them are DR5 and DR10
(``top_drift``), DR11 (``top_bond_stack_errors_det``), DR14
(``top_bond_efficiency_12g8``), DR16 to DR20 (``top_crypt_mac_replay``,
``top_crypt_retrain_saturated``, ``top_crypt_link_domain_reset``,
``top_crypt_efficiency``, ``top_crypt_every_epoch``) and G
(``top_retrain_sb_waiting``). In continuous integration the crypto build is
run whole by ``top_crypt_linkup`` alone, and its units by their unit tests.
The bonded crypto build (``top_crypt_bond_linkup``), the replay timer
retrain (``top_timer_retrain``) and the partner of the other build
(``top_bond_other_build``) run only under ``make regress`` as well. No
crypto bench is in the coverage subset, and every unit test is left out of
it.

The coverage subset must reach the targets of ``make coverage`` on its own,
so its figures are those of the subset and not of the full run. Its line and
branch figures are those of the x64 and bonded benches, the two that it
builds. On the databases of the six-core run described below,
``python3 dv/coverage/run.py --ci --report`` gave 1,860 of 1,987 lines
(93.6%, 133 excluded), 1,183 of 1,284 branches (92.1%, 26 excluded) and 82
of the 83 cover points for the present 13 tests, and printed
``c_fail_build`` as left to ``make regress``. That run's own figures are
those of the 25 tests of the subset of that time, on all three benches. The
figures of every test are those of the coverage half of ``make regress``.

``ci-mutants`` leaves out the thirteen rows of the enabled units that are
proved equal (``M14``, ``M20``, ``M25``, ``M27``, ``M44``, ``M46``, ``M58``,
``M59``, ``M72``, ``M73``, ``M80``, ``M82``, ``M88``), because no test
catches them and their proofs took 1,357 s of processor time in that run,
``M20`` and ``M59`` about 400 s each. Each of the 75 rows that it runs is
caught by a unit test or by ``top_drift_headroom`` or ``top_bond_dead_m0``,
all of which are in the simulator subset.

Verilator lint of the bonded build with ``CRYPTO`` of 1 took 487 s of the
961 s of processor time that Verilator reported for lint in the six-core run.
It runs under ``make regress`` as ``make lint-verilator-bonded-crypto``, and
in continuous integration slang alone lints that build.

``make regress`` runs every test of ``dv/tests.txt`` in the simulator, the
coverage run over every test, ``make mutants`` and
``make lint-verilator-bonded-crypto``, in the same way and with the same
closing line. It is run before every submission.

Run time on two cores
---------------------

The subsets are sized for a machine of two cores, where a run must end within
100 minutes. Every simulation runs on one thread, because the steps share the
job slots and a thread per core oversubscribed the machine. On two two-die
tests this cut the processor time by a third and left the logs unchanged
(the figures are given with the tool settings).

The present subsets were run whole by ``.ci/run`` on a clean clone of this
tree, as root with an empty ``HOME`` and ``CI`` set, pinned to two cores of
this machine (``nproc`` gives 2) while the other six ran the regression. The
run closed with 185 passed and 0 failed in 4,923 s (82 minutes). The steps
took, each from its start on its slot: ``ci-coverage`` 4,671 s,
``ci-test`` 1,074 s, Verilator lint 447 s, ``ci-mutants`` 386 s, the lane-map
proof 241 s, the other six proofs 16 s to 58 s, slang 2 s and elaboration
6 s. The coverage subset reached 1,866 of 2,007 lines (93.0%, 133 excluded),
1,188 of 1,290 branches (92.1%, 26 excluded) and 82 of 83 cover points, with
``c_fail_build`` left to ``make regress``.

The subsets were sized before that run from an estimate, made from the
processor time of each job in the six-core run below (each test's ``cpu``
column, the build times of the coverage benches, the reports of the proofs,
eqy and Verilator lint, and the wall-clock time of each mutant run on its
slot). The estimate takes every job to hold one slot for its processor time, a
coverage test to wait for every bench of its run, and each slot to take the
longest job that is ready when it frees.

.. list-table:: Estimated two-core run time, processor seconds
   :header-rows: 1
   :widths: 44 28 28

   * - Work
     - Subsets of the six-core run
     - Present subsets
   * - coverage bench builds
     - 2,352, 1,783 and 1,238 (x64, bonded, mixed)
     - 2,352 and 1,783 (x64, bonded)
   * - coverage tests
     - 3,337 (25 tests)
     - 1,600 (13 tests)
   * - simulator tests
     - 3,224 (183 tests)
     - 1,062 (162 tests)
   * - mutants
     - 1,732 (88 rows)
     - 374 (75 rows)
   * - proofs
     - 607 (7 proofs)
     - 607 (7 proofs)
   * - Verilator lint, slang and elaboration
     - 978
     - 491 (978 less the 487 of the bonded crypto build)
   * - all work
     - 15,247
     - 8,265
   * - estimate on two slots
     - 7,624 s (127 minutes)
     - 4,133 s (69 minutes)

Both estimates are half the work, because no chain of jobs is longer. In
the subsets of the six-core run the longest chain was the bonded and the
mixed builds on one slot (3,021 s) followed by a coverage test. In the
present subsets it is the x64 build (2,352 s) followed by its longest
coverage test (``top_skew_rates``, 169 s). The two-core run of the same tree
below finished about 11,100 processor-seconds of work in its first 6,400 s on
its two pinned cores, with other work on the machine. At that rate a run of
the present subsets would take about 79 minutes there.
The cheap steps of the present run were also timed alone on two pinned cores
of this machine, each with ``taskset -c 0,1 make -j2 step-NAME``, under
lighter load than that run. ``lint-verilator`` took 760 s (756 s of
processor time) while it still held the bonded crypto build, ``lint-slang``
2 s, ``elab`` 4 s, ``ci-mutants`` 163 s (319 s, 74 passed and the one listed
row) and the seven proofs 224 s together (425 s). Once the bonded crypto
build was taken out of it, ``make lint-verilator`` used 392 s of processor
time and ``make lint-verilator-bonded-crypto`` 408 s, run side by side
without pinning while other work held the machine's load average between 3.7
and 9.6.
With these in place of the six-core figures the work is 7,939 s and the
estimate 3,970 s (66 minutes).

Work that no smaller subset can shed takes 62 minutes of the estimate
(7,489 s of processor time on two slots). It is made up of the two bench
builds (4,135 s), the coverage tests that between them hit every cover point
but ``c_fail_build`` (1,600 s), and lint, elaboration, the proofs, the unit
tests and the mutant rows that a test must catch (1,754 s). The rest is the
two-die tests of the simulator subset (780 s).

The figures below were measured by ``.ci/run`` on clean clones of earlier
trees, as root with an empty ``HOME`` and ``CI`` set. The two-core run was pinned to
two cores of this machine (``nproc`` gives 2 there) while other work used the
remaining six, so it is not a run on an idle machine.

.. list-table:: Continuous-integration run time
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Two cores
     - Eight cores
   * - ``ci-test`` (97 tests)
     - 1,587 s
     - 700 s
   * - ``ci-coverage`` (14 tests and the two-die build)
     - 3,327 s
     - 1,781 s
   * - ``mutants`` (30 rows)
     - 557 s
     - 839 s
   * - proofs (lane map, replay, training, credits)
     - 300, 52, 47 and 30 s
     - 578, 104, 62 and 473 s
   * - lint and elaboration
     - 22 s
     - 30 s
   * - whole run, steps side by side
     - 3,345 s (56 minutes)
     - 1,781 s (30 minutes)

The coverage subset reached 1,556 of 1,635 lines (95.2%, 101 excluded) and
993 of 1,056 branches (94.0%, 16 excluded), and hit all 62 cover points.
In the two-core run ``ci-test`` failed one test, ``top_reset_first_access``,
whose check of the registers during a link-domain reset still expected the
last mirrored values. The test was corrected to the register section's rule
after that run, and passes in the simulator on seeds 94, 2 and 3. The
eight-core run, on the final tree, passed every step but ``ci-coverage``,
where ``top_reset_first_access`` failed in the coverage build (listed in the
known issues). Its coverage subset reached 1,584 of 1,662 lines (95.3%, 101
excluded) and 1,003 of 1,064 branches (94.3%, 16 excluded), and hit all 62
cover points.

The last ``.ci/run`` of this tree with its earlier subsets ran on a clean clone pinned to six cores
(``nproc`` gives 6), as root with an empty ``HOME`` and ``CI`` set, while
the other two cores ran the two-core run and layouts shared the six. It
passed every step and closed with 194 passed and 0 failed in 3,563 s. The
coverage subset ran 25 tests and reached 1,876 of 1,987 lines (94.4%, 133
excluded), 1,189 of 1,284 branches (92.6%, 26 excluded) and all 83 cover
points. The simulator subset took 2,039 s, the mutants 2,116 s and
Verilator lint 1,376 s. The two-core run of the same tree had not finished
after 98 minutes (Known issues).

The final ``.ci/run`` of the release before the crypto build ran on a clean
clone with eight job slots on an otherwise idle machine, as root with an
empty ``HOME`` and ``CI`` set. It passed every step and closed with 155 passed and 0 failed in
1,778 s. The simulator subset (144 tests) used 1,564 s of processor time and
the coverage subset 6,435 s, of which 3,742 s went to the three bench builds.
The coverage subset ran 25 tests and reached 1,757 of 1,842 lines (95.4%,
129 excluded), 1,112 of 1,168 branches (95.2%, 24 excluded) and all 83 cover
points. The mutants took 970 s and the proofs 31 s to 273 s each.

On the tree with the bonded build, ``.ci/run`` was run on a clean clone with
eight job slots while a layout took two of the cores. It passed every step
and closed with 164 passed and 0 failed in 4,484 s (75 minutes), using 380
minutes of processor time. The proofs took 70 s (turns), 119 s (bonded
training), 133 s (training), 167 s (replay), 452 s (credits) and 937 s (lane
map, two tasks), the mutants 1,882 s and the simulator subset (153 tests)
2,596 s. The coverage subset built three benches (x64, bonded and mixed,
7,528 s of processor time together), ran 24 tests with the one known
failure, and reached 1,726 of 1,811 lines (95.3%, 121 excluded), 1,087 of
1,142 branches (95.2%, 20 excluded) and all 82 cover points.

The two-die tests outside that run's simulator subset (12 bonded and 34 x64) were
run in the simulator on the tree before the last fabric-clock changes,
pinned to two cores, and all passed but ``top_bond_latency_shared``, which
was then held to the x64 bound of 16 link cycles. The drift tests among
them passed again after those changes. ``top_bond_stack_errors_det`` and
``top_bond_det_latency_17g07`` also pass on seeds 2 and 3.

The four low-latency tests were run in the simulator on this tree on their
listed seeds and on seeds 301 and 302 (``make test``), and all twelve runs
passed. The table gives the adapter latency of each direction over the three
runs of each test, PHY model excluded.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - A to B, link cycles
     - B to A, link cycles
     - Limit
   * - ``top_latency``
     - 14.5 to 15.5
     - 14.5 to 15.5
     - 16 (requirement)
   * - ``top_bond_latency``
     - 14.5 to 15.5
     - 14.4 to 15.5
     - 16 (requirement)
   * - ``top_latency_x32``
     - 18.4 to 20.6
     - 18.4 to 20.6
     - 21 (specification)
   * - ``top_bond_latency_shared``
     - 18.5 to 20.4
     - 18.5 to 20.5
     - 21 (specification)

On the tree with the merge-hold count, ``make regress`` ran as one run
(``.ci/run regress`` on a clean clone, pinned to six cores while gate-level
simulation, synthesis and a two-core run used the machine too). In the
simulator 216 of 220 tests passed. Two were stopped by the runner's
wall-clock limit of that time after 196 s and 258 s of processor time and
passed on this tree, whose runner limits processor time, and the other two
are listed as failing in the known issues (``top_bond_drift`` on its listed
seed, and the clean rounds of ``top_bond_det_latency_4g27``). In the coverage
build 175 tests passed. The bonded benches and the protocol unit benches did
not build under Verilator, for two faults that are fixed in this tree, so
their 42 tests and the 20 bonded cover points were not measured there, and
the two first-access tests failed with the test of before its APB fix.
Earlier, under Verilator two back-to-back accesses from one call in a loop
left ``PSEL`` low, so the later reads of each group saw no access and read 0.
With the test changed to keep ``PSEL`` high between such accesses,
``top_reset_first_access`` passes in the coverage build on seeds 94, 2 and
3. Over the tests that ran, the coverage reached 1,990 of 1,993 lines (99.8%,
138 excluded), 1,209 of 1,224 branches (98.8%, 24 excluded) and 63 of 83
cover points.
