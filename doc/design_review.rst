=============
Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, and errors
and resets in mid-operation. Each finding below was shown with a failing case
and the plan was fixed. Rows DR1 to DR10 come from the first reading, rows
A to D from a second reading of the fixed plan, rows E to G from a
reading of the changed design (the retiming PHY and drift tracker,
deterministic release and the split sequencer), row H from a failing
two-die test, rows DR11 to DR15 from a reading of the bonded build's
plan, row I from a measured case of the bonded unit test, rows DR16
to DR20 from a reading of the crypto build's plan, and row J from a
measured case of the two-die efficiency test in deterministic mode. Every
covering test named below is in ``dv/tests.txt`` and runs under ``make test``, and the models run
under ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR1
     - An R_HDR late in flit n changes RID, and flit n+1 finishes a straddling
       beat and carries a beat of the new RID. The receiver unpacks n+1
       before it accepts n, so with contexts updated only at accept the beat
       goes to the old RID. S_HDR and straddling W beats fail the same way.
     - corruption, hang
     - Committed and speculative copies of the R and S contexts and of the
       straddle position. The speculative copy advances at unpack and is
       reloaded from the committed one when an unpacked flit is dropped.
     - ``top_hdr_change``, ``top_hdr_change_crc``, ``flit_rx`` and the
       receive pipeline model
   * - DR2
     - One flit completes two beats of a channel, so a committed Gray pointer
       steps by two and the fabric side can sample a false value. AW, AR and
       B can step by many entries per flit.
     - corruption, loss
     - No Gray pointer moves more than one step per clock. W, R and stream
       buffers are split into two banks by entry parity, and their send
       FIFOs publish one pointer for each parity. AW, AR and B publish a
       pointer that chases the real one.
     - Gray-step assertion on every asynchronous FIFO (``async_fifo`` and
       every top-level test), ``top_sat_w``, ``top_sat_r`` and ``top_sat_s``
   * - DR3
     - Stream-only traffic at 12.8 GT/s offers 1.33 beats per link clock and
       every third flit completes two beats, but a receive RAM has one write
       port.
     - loss
     - The two-bank split of DR2 gives two write ports.
     - ``top_sat_s_12g8`` and ``top_sat_s``
   * - DR4
     - The fabric holds WREADY low until the W buffer is full. A retrain
       makes the partner replay flits already accepted, and their
       speculative writes land on the oldest unread W entry. A bad flit with
       corrupted tags does the same.
     - silent corruption
     - No speculative write for IDLE, MARKER or an unexpected sequence
       number, and every speculative write gated by real free space. An
       assertion checks that an accepted flit never meets the gate.
     - ``top_rxb_full``
   * - DR5
     - Drift carries the latest lane's code across 63/0 and it needs a word
       delay of -1, or a lane at the skew limit needs a ninth word. Flits
       fail CRC, D goes stale and x32 loses its word parity.
     - missed requirement
     - The PHY's retiming stage keeps a lane's stream in place for one-step
       code moves in either direction over 16 UI, so drift needs no deskew
       compensation. The tracker moves the clock code and every lane code
       together, and a state-keeping retrain is requested after 896 net moves,
       before the retiming range runs out.
     - ``top_drift`` (both signs, crossings of 63/0 both ways, no CRC error),
       ``top_drift_x32``, ``top_drift_headroom``, ``deskew`` (skew corner and
       word-aligned latest lane) and ``clk_cal``
   * - DR6
     - The partner resets while this die's manager port has opened a 16-beat
       write and forwarded 6 beats. After link-up the next write's beats
       finish the old burst at the old address and the W channel hangs. A
       read with 5 of 16 beats delivered is completed with 16 beats.
     - corruption, hang
     - The manager port forwards W only after its AW and closes every opened
       burst with zero-strobe beats. The subordinate port completes only the
       undelivered read beats.
     - ``top_partner_reset``, ``proto_partial_read`` and
       ``proto_open_write_burst``
   * - DR7
     - A die's sideband resets alone, or the die resets fully. Its first frame
       carries sequence bit 0, which the partner takes as a retransmission,
       so the frame is dropped for good or answered with a stale reply.
     - hang, wrong data
     - A session number in the hello, which skips the duplicate check. A new
       session resets the expected bit and clears stored replies.
     - Training handshake model with a one-sided reset, ``sideband``,
       ``sideband_x`` (a remote access in the first cycle after each reset),
       ``top_sideband_reset`` and ``top_partner_reset``
   * - DR8
     - A retrain under traffic fails every attempt and stops in FAILED. With
       completions only at a link reset, 60 outstanding requests hang, and a
       new read answered at once is taken for an older read's answer.
     - hang, ordering
     - Entering FAILED performs the link-reset completions, in issue order
       per ID, before any new request is answered.
     - ``proto_failed_mode``, ``top_failed_sideband`` and
       ``top_failed_lanes``
   * - DR9
     - With one write per set of units, B responses go one per slot and the
       mix needs 53 slots per 48 data slots, 84.9% against the required 85%.
     - missed requirement
     - B responses accumulate up to 12 per slot, packed when full, when the
       slot would be empty, or after an age limit.
     - ``top_efficiency`` (92% measured)
   * - DR10
     - The drift tracker ran only in ACTIVE. Drift during the sweep is
       already inside the measured centre of a late lane, and the tracker
       then moves every lane by the full drift.
     - missed requirement
     - The tracker runs from the end of clock calibration, and sweep codes
       are offset by its accumulated moves during the settle time.
     - ``top_drift`` with drift from reset, ``eye_sweep`` and the eye-centre
       figure of ``make sweep``
   * - DR11
     - Bonded build, deterministic mode. W beat k travels on stack 0's flit
       and beat k+1 on stack 1's flit of the same clock. Stack 0's flit fails
       its CRC and is replayed about 35 clocks later. Stack 1's flit commits
       on time, but the merge holds beat k+1 behind beat k, so a beat that
       was never replayed reaches the fabric 34 clocks late and uncounted.
     - missed requirement
     - In deterministic mode a drop by either stack's own rules drops the
       other stack's DATA flit of the same arrival clock (on a shared module,
       its next flit) and that stack sends its NAK, so both stacks replay
       together. Cross-module deskew makes the arrival clocks equal. Only a
       DATA flit is forced, because forcing replays made two stacks whose
       replays arrive a clock apart keep dropping each other's.
     - ``top_bond_stack_errors_det``, ``top_bond_stack_errors_shared``,
       ``top_bond_det_latency_*`` (errors on stack 0) and ``flit_rx_lock``
   * - DR12
     - 64 writes and 64 reads are outstanding, software requests a rate
       change, and at the new rate one direction of module 1 no longer
       trains. Treating the changed module set as a link reset completes all
       128 with SLVERR, although a requested retrain must lose no
       transaction.
     - loss
     - The bonded build always runs two link stacks. Each training places
       them per direction, one per module or both on one module in alternate
       flits, and a retrain may change the placement while both stacks keep
       their state.
     - ``top_bond_dr12``, ``top_bond_module_drop`` and
       ``train_seq_bond_place_change``
   * - DR13
     - Die B resets. Die A completes its old transactions and takes writes X
       then Y with one ID while the link trains, dealing X to stack 1 and Y
       to stack 0. At link-layer init the turn restarts at 0, so die B
       delivers Y before X and the W beats join the wrong bursts.
     - corruption
     - Each channel's deal turn restarts in the handshake that empties its
       send queues at the link reset, and its merge turn in the one that
       empties its receive buffers. Requests taken later are dealt from
       stack 0.
     - ``top_bond_dr13``, ``top_bond_partner_reset``,
       ``proto_x2_dealt_after_reset``, the bonded model and the
       ``rd2d_bond_turns`` proof
   * - DR14
     - 256-byte reads with changing RIDs dealt beat by beat put each read's
       two beats on different stacks, so each costs two R_HDR slots: 54.1
       slots per 48 data slots, 83.2% of raw bytes at 12.8 GT/s, below the
       85% target.
     - missed requirement
     - W, R and stream beats change stack after two beats or after a beat
       with LAST. The 85% and 78% figures hold for the bonded build at
       12.8 GT/s, where the ports can fill the bond, and a port-rate figure
       is added at 17.07 GT/s, where they cannot.
     - ``top_bond_efficiency_12g8``, ``top_bond_efficiency_12g8_err``,
       ``top_bond_port_rate`` and ``top_bond_port_rate_err``
   * - DR15
     - Module 0 is dead in one direction, so only module 1 is active, and
       dealing entry k to module k mod M with M = 1 sends every entry to
       module 0, whose queue fills and hangs every channel.
     - hang
     - Removed with DR12: entries are dealt to stacks, not modules, and a
       stack is always placed on a module that trained.
     - ``top_bond_dr15_m0``, ``top_bond_dr15_m1``, ``top_bond_dead_m0``,
       ``top_bond_dead_m1`` and ``train_seq_bond_dead_m0``,
       ``train_seq_bond_dead_m1``
   * - DR16
     - Flit s (DATA) fails its CRC and is replayed, going out as REPLAY.
       With the kind authenticated, the receiver's MAC never matches, and
       every CRC error forces a link reset, about every 1,000 flits at a
       flit error rate of 1e-3.
     - loss of every outstanding transaction, missed requirement
     - Kind, ack, NAK and the credit report are not authenticated. The
       sequence number, the slot tags and the crypto fields are.
     - ``top_crypt_mac_replay``, ``top_crypt_efficiency_err``
   * - DR17
     - A retrain at saturation leaves 35 to 55 unacknowledged flits over 4
       to 7 epochs, so the dies' counters and key sets differ and an
       agreement check fails every attempt. A stream made secure at a
       retrain decrypts replayed clear flits, and the last stream made clear
       lets replayed ciphertext through as plaintext.
     - loss, silent corruption
     - A state-keeping retrain compares no counters or key sets. A changed
       setting applies from the first newly packed flit that does not end a
       straddling beat, whose sequence number SBM_CRYPT carries, and a
       mismatch keeps the last agreed settings. The bypass is chosen at
       link-layer init only.
     - ``top_crypt_retrain_saturated``, ``top_crypt_secure_change``,
       ``top_crypt_set_held``
   * - DR18
     - The sending die's link domain resets under secure traffic. Its
       counters restart at 0 while its keys stay loaded, so counter blocks
       repeat under one key.
     - security
     - Transmit counters and key-valid flags share the link-domain reset,
       and only a new commit validates a set. A secure stream without a
       valid key fails link-layer init with crypto reason 2.
     - ``top_crypt_link_domain_reset``, ``top_crypt_partner_reset`` (the
       crypto scoreboard fails any counter block used twice under one key)
   * - DR19
     - Every stream secure on 256-byte packets: a floor of 86.4% less two to
       four MAC slots per 120 gives 84.2% to 85.0% at ``EPOCH`` 8.
     - missed requirement on that mix
     - ``EPOCH`` goes up to 32. The target's own mix of 256 B to 4 KiB
       keeps about 89% at the default.
     - ``top_crypt_efficiency``, ``top_crypt_efficiency_256b``
   * - DR20
     - Low-latency mode, ``EPOCH`` 8, saturated W: when an epoch's MACs
       check, the whole epoch commits at once, and a W bank's Gray write
       pointer moves by 7 or 8, so the fabric side can read entries that
       are stale or not checked.
     - corruption
     - A checked epoch is released through the release queue one flit per
       link clock, so each bank's pointer moves by at most one.
     - ``top_crypt_every_epoch`` (Gray-step assertion on every crossing at
       every ``EPOCH``), ``flit_rx_crypto``
   * - A
     - A flit that was never unpacked (duplicate, IDLE, MARKER, unexpected
       sequence) is dropped and the speculative contexts are reloaded,
       losing the advance made by an unpacked flit behind it that is then
       accepted.
     - corruption
     - Dropping a flit that was not unpacked leaves the speculative contexts
       unchanged. Dropping one that was unpacked reloads them and drops every
       flit behind it in the pipeline. The receive pipeline model showed that
       dropping only the unpacked ones loses a REPLAY of E that arrives as a
       corrupted E is dropped, so every flit behind is dropped.
     - Receive pipeline model, ``flit_rx`` (its counterexample and both
       cases as directed tests) and ``top_hdr_change_crc``
   * - B
     - After a sideband reset a die picks a session number that the partner
       already holds, so its hello is taken as old and the bit stays out of
       step.
     - hang
     - The die first asks the partner for the last session number held from
       it (query and hello skip the duplicate check) and uses that plus one.
       A new session resets the expected bit and clears stored replies, and
       fresh capabilities mean the link-layer state is lost.
     - Training handshake model, ``sideband``, ``sideband_x`` and
       ``top_sideband_reset``
   * - C
     - After a link reset a read response waits behind W data the fabric
       never sends, or behind a write response, and the port hangs.
     - hang
     - Reads and writes are completed independently, each class in its own
       issue order. A read returns only its undelivered beats as SLVERR with
       RLAST on the last. A write takes and drops its owed W data, then
       answers SLVERR.
     - ``proto_copy_deadlock`` and ``proto_partial_read``
   * - D
     - A fabric-domain reset alone leaves the local ports with transactions
       to complete for agents that were reset with them.
     - hang, protocol error
     - The agents on the local fabric ports are taken to be reset with the
       fabric domain, so the local ports start empty. The partner sees a link
       reset and completes on its own ports.
     - ``proto_fabric_reset`` and ``top_fabric_reset``
   * - E
     - The eye sweep's one-cycle done pulse arrives while the sequencer's
       outgoing message is still waiting for the sideband, so the sequencer
       never sees it and the step times out.
     - hang (attempt lost)
     - The sequencer keeps every done pulse of a unit until its step takes
       it.
     - ``train_seq_stall_done`` (one-cycle done pulses and a stalled
       sideband)
   * - F
     - With a long dwell the tracker makes hundreds of moves during the eye
       sweep, but the headroom count started at the end of the sweep, so a
       lane could leave the retiming range before the retrain request.
     - corruption
     - The headroom count starts with clock calibration, right after the
       calibrate handshake re-centres every lane.
     - ``clk_cal`` and ``top_drift_headroom``
   * - G
     - A software retrain request written in ``TS_ACTIVE`` while a sequencer
       message still waits for the sideband was taken as a single-clock
       pulse, so it was lost and the link stayed up.
     - missed request
     - The request is held until ``SBM_RETRAIN`` can be sent, and dropped
       only when the die leaves ``TS_ACTIVE`` by another cause first.
     - ``train_seq_sw_retrain_held`` and ``top_retrain_sb_waiting``
   * - H
     - A setting written while the link domain is in reset did not reach the
       training that follows, because the first settings mirror after the
       reset had been launched before the write and held in the crossing.
     - wrong setting
     - The link domain keeps the first mirror after a reset as the
       reference for requests only, and takes the settings from the second.
     - ``regs``, ``top_fail_settings``
   * - I
     - Bonded build, deterministic mode. The lockstep hold of DR11 ends at
       the first flit of a stack's replay, and a later flit of that replay
       arrives after it. The merge holds the other stack's on-time entries
       behind the replayed ones, which commit later (``flit_rx_lock`` seed 1:
       484 of 6,992 on-time flits), and with the modules at different widths
       it holds on-time entries behind the slower stack. These entries reach
       the fabric late, and nothing counts them.
     - missed requirement
     - Every entry that the merge holds behind the other stack is counted,
       per stack, in ``REG_CNT_HELD`` and ``REG_S1_CNT_HELD``. The count is
       decided in the link domain by following each channel's merge order
       over the publish cycles of both stacks' receive buffers
       (``rd2d_proto_held``), so it is exact against the commit clock and
       independent of fabric backpressure. Every entry neither on a late
       flit nor counted there keeps the latency of one link.
     - ``flit_rx_lock`` (seeds 1 and 2, every clock checked against the
       bench's own count, unequal widths included), ``proto_x2`` (all six
       channels), and the deterministic error rounds of
       ``top_bond_det_latency_17g07`` and ``top_bond_stack_errors_det``
   * - J
     - Deterministic mode at the reset ``OFFSET`` of 64, both dies
       saturating W with write bursts and S with stream packets, no reads.
       Each W and S entry stays in its 64-entry receive buffer from its
       arrival to its commit, ``OFFSET`` - D link clocks, so the
       credit loop of up to ``OFFSET`` + D + 25 link clocks, 103 at the D of
       14 at 17.07 GT/s, needs up to 97 credits on each channel at 15/16 of
       a beat per link clock. The sender waits for credit, and 62.7% of raw
       link bytes carry payload against the required 85%.
     - missed requirement
     - The W, R and S receive buffers hold 128 entries in every build, which
       covers the loop (interface, Credits) while D is at most 45. The
       ``SBM_CAPS`` depth fields give the depth in units of four entries in
       every build, so 128 fits the 6-bit field, and the credit counters
       and buffer positions gain a bit.
     - ``top_efficiency_wr_det``, ``top_efficiency_wr_err_det``,
       ``top_bond_port_rate_det``, ``top_rxb_full``, ``train_seq`` (depth
       fields and credit loads checked)
