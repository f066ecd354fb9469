============
Known issues
============

Each item below is a feature not yet built, a missed target, a weakness or a
failing test, with its reason. An item for a failing test starts with the
test's name as a literal and names each check that fails by a part of the
message that the check prints, as a literal after the word message (or the
message ``timeout`` for a run stopped by its time limit). The test runner
reports that test without failing the run only when every error that the run
prints holds one of these parts.

Features not yet built
======================

Every feature of the requirements is built. Of the later work, the bonded
build (``MODULES`` of 2) is built and tested. The crypto build (``CRYPTO``
of 1) is specified in "Crypto build" of the Raritan-D2D interface, its
protocol is model-checked by ``model/crypt.m``, and its units are built and
wired into ``rd2d_top`` for both ``MODULES`` values: the key engine, the
send unit ``rd2d_crypt_tx`` between the packer and the replay buffer, the
receive unit ``rd2d_crypt_rx`` between the receive check and the unpack,
the packer's epochs, counters, key switch and MAC slots, the receive path's
release of checked epochs, the stream classes of the protocol unit, the
agreement and counter exchange of the sequencer and the crypto registers.
Each unit has its own unit test, and the two-die tests of the crypto build
run on the whole top (see Failing tests for those that fail). Parts of the
crypto build that are not built or not run:

- The receive buffers have the depths of ``CRYPTO`` of 0 (32, 64 and 128
  entries) and are not grown for the crypto pipelines and the epoch hold,
  in which one channel can fill 105 more entries ("Receive buffers and
  credits" of the interface). With every stream secure at ``EPOCH`` 8 and
  ``OFFSET`` 128 the deterministic efficiency tests pass
  (``top_crypt_efficiency_det``, ``top_crypt_efficiency_err_det``), but no
  test measures a larger ``EPOCH`` or one channel alone at full rate in
  deterministic mode, where the sender can wait for credit.
- ``make synth`` of the crypto top at full size was not run for either
  ``MODULES`` value. The send and receive units are each several million
  cells whole (17 AES-256 pipelines and 4 and 7 GHASH units per link stack),
  and only their own logic, with the cipher and GHASH units as black boxes
  or registers, has been synthesized (see Verification). The area and
  timing of the crypto build are therefore not known.
- Layout of the crypto build (``make pnr``): the GHASH multiplier, the
  AES-256 pipeline, the key expansion and the powers of the hash key are
  laid out whole, the key unit at two powers of the hash key instead of 16
  and the GHASH of one stream at three slots instead of 15 (Layout and
  sign-off, Results). The send and receive units are not laid out: they
  have no size parameter (``SLOTS`` comes from the package and ``STACK`` is
  an index), and unit by unit they would need laid-out cipher and GHASH
  blocks as macros beside their own logic of some 223,000 cells. The link
  units that take ``CRYPTO`` (``rd2d_flit_tx``, ``rd2d_flit_rx``, the
  sequencer and the register file) are laid out only at ``CRYPTO`` of 0.
  The crypto units have no entry in the port budget table, because
  ``make port-budget`` synthesizes the tops without the crypto build, so
  every port of theirs is split at half the period. The reduced key unit
  meets hold at BC by 0.4 ps, from ``i_wr_key`` to its key registers, whose
  clock arrives 6 ps after the reference register.
- The coverage of the new and changed RTL in the two-die crypto benches, the
  formal proof that no entry of an epoch is committed before its MACs check,
  and its concurrent form in the simulator are not done. The crypto benches
  take about 40 minutes each to build for coverage.
- The GHASH units are not shared between streams. A flit carries the slots
  of at most two streams, so the slot multipliers of streams 1 to 3 could be
  shared, about a quarter of the send unit's area by estimate.

The other items of the later work are not built.

Missed targets and weaknesses
=============================

- Synthesis of the full-size x64 top (``make synth``, 459,305 cells) misses
  the link clock at the slow corner by 35.9 ps, and meets the fabric clock
  with 73 ps and the sideband clock with 2,085 ps. The failing path runs in
  the receiver's write stage, from a registered slot tag of stack 0
  (``b_tags_r`` of ``rd2d_flit_rx``) through a chain of 16 AO32 gates that
  picks a stream slot's data to ``o_s_data`` of ``rd2d_flit_rx_write``. That
  RTL did not change on this tree; the earlier synthesis of the top met the
  link clock with 89 ps. The receiver's layout meets setup
  (``rd2d_flit_rx``, ``make pnr``). No attempt to shorten the chain was made
  on this tree, for want of time to lay out and test the receiver again.
  Synthesis trades slack for area against its own estimate, so these
  figures move by up to 140 ps between small changes, and no margin is
  proven against the next change.
- Synthesis of the bonded top (``make synth-bonded``, 876,227 cells) meets
  the link clock with 68 ps, the fabric clock with 175 ps and the sideband
  clock with 1,874 ps at the slow corner, after the subordinate port's path
  from the R beat ID to the freed slot's age was shortened (it missed the
  fabric clock by 10.3 ps before). The worst link path is the saturating add
  of the register file's held counter of stack 1 (``cnt_held_r`` of
  ``rd2d_regs``), whose carry and saturation run through about 30 gates and
  which has missed the link clock by up to 129.1 ps in earlier runs of the
  same RTL, so the bonded link margin is not proven. Its layout
  (``rd2d_regs_x128``) meets setup.
- Layout (``make pnr``): the units are laid out one by one, and no layout
  of the whole top was made. The port budgets bound the paths between units
  only as the synthesized top times them: the wires of the top between units
  and its clock distribution, which must bring every unit's reference
  register within 50 ps of the others, are not laid out or timed. No DRC or
  LVS beyond the router's own checks, antenna or IR-drop analysis was run.
  The ASAP7 RAM macros have typical timing only, so they are not timed at
  the true corners.
- The proofs are bounded: the lane map at 5 steps, replay at 36 and credits
  at 8. The training proof shows the bound on the end of training for step
  timeouts of 1 to 31 only, because wider clock counts take too long to
  decide.
- With a reference-pulse period longer than the time from ``TS_PHY_RATE`` to
  the deskew step, a training can wait up to one period in ``TS_EYE``,
  because the deskew pattern starts only after a pulse has aligned the
  multiframe counter.
- The send-side row of the low-latency budget (2.05 to 2.91 link clocks) is
  stated for link and fabric clocks at 533 MHz only.
- Low-latency mode meets the requirement of 16 link cycles each way only at
  x64 with one stack per module. A stack that sends in every second link
  clock has the specification's bound of 21 (x32, or a shared module at
  x64), and a stack on a shared x32 module that of 31. ``top_latency_x32``
  and ``top_bond_latency_shared`` measure the first two cases. No test
  measures the shared x32 module or split stacks at x32 in the bonded build.
- The delivery time of a W, R or stream beat is predicted to the fabric
  edge only for single transfers on an idle link of the x64 build at
  17.07 GT/s in low-latency mode (``top_latency_channels``). Under load, in
  deterministic mode, at other rates and in the bonded build, the send-queue
  tests (``top_txq_stress``, ``top_txq_stress_x128``, ``top_txq_pairs``)
  check order, content, loss, duplication and ``REG_CNT_DROP``, but no
  latency.
- Tests not covered: continuous integration runs every unit test but only a
  marked subset of the two-die tests (in the simulator and, a smaller one, in
  the coverage build), and each error-path test on one seed. Every test runs
  under ``make regress``. The Verification document lists the tests left to
  it under Continuous integration and gives the runs on further seeds.
- The macro build runs in three tests of ``dv/tests.txt``
  (``flit_rx_macros``, ``flit_rx_release_macros`` and
  ``top_traffic_macros``). Every other test runs the RAM wrapper on its flop
  arrays.
- The transmit FIFO rows are written every cycle to keep the fabric push off
  the row enables, which costs dynamic power on the AW, AR and B queues.
- Bonded build, deterministic mode: a stack that has dropped a flit holds
  the other stack's DATA flits off until it accepts a flit again, so the two
  stacks replay together. The hold ends at the first flit of the replay. When
  a later flit of that replay arrives more than ``OFFSET`` - D - 3 link clocks
  after an on-time DATA flit of the other stack, the merge still holds that
  flit's entries, and with the modules at different widths it holds on-time
  entries behind the slower stack. Such entries are now counted in
  ``REG_CNT_HELD`` and ``REG_S1_CNT_HELD`` (interface document, Merge holds),
  but they still reach the fabric late. Holding the other stack through the
  whole replay made two stacks with unequal replays force each other's new
  flits for as long as traffic lasted. The efficiency in deterministic mode
  was measured only at 12.8 GT/s and a flit error rate of 1e-3
  (``top_bond_efficiency_12g8_err_det``, ``make test``), and the port-rate
  figures are taken in low-latency mode.
- Bonded build, deterministic mode, under load: with saturated traffic,
  fabric backpressure and a flit error rate of 5e-3 on stack 1, the merge
  held 1,802 to 2,557 of 7,846 to 8,455 entries per direction behind the
  other stack (``top_bond_stack_errors_det``, seeds 111, 2 and 3, ``make
  test``). These entries are counted in ``REG_CNT_HELD`` and
  ``REG_S1_CNT_HELD`` but reach the fabric late, so under such load the
  latency of deterministic mode is fixed for 70% to 78% of the entries only.
  The share held under load without flit errors was not measured.
- Bonded build with the modules at different widths: ``REG_LATENCY`` holds
  stack 0's D, which is one below the D of a stack on an x32 module.
- The scoreboard's merge-hold count takes the D of both stacks from
  ``REG_LATENCY``, which is right only when both modules run at one width,
  and numbers the merge groups from the start of its flit log, which must
  start with both turns at stack 0 and must not span a link reset. It runs
  only in the split x64 tests named in Verification (Bonded build), not at
  unequal widths, on a shared module or across a link reset.
- Continuous integration misses its aim of half an hour, and on this tree
  its limit of 100 minutes on two cores is not shown to hold. A run of
  ``.ci/run`` on two pinned cores (``nproc`` giving 2), with layouts and
  synthesis on the other six cores, started again after the machine's disk
  had filled and stopped a first run: Verilator lint passed in 535 s and the
  simulator subset in 1,326 s, with no failure, and its coverage step had
  built the bonded two-die bench in 2,857 s (2,526 s of processor time) and
  the x64 one in 5,595 s (3,732 s), and had passed the first of its 13
  tests when the work on this tree ended, 96 minutes into the run, so the
  other coverage tests, the mutant rows, the proofs, slang lint and
  elaboration had not yet reported. Most of either build is
  the one file of some 51 MB that holds the testbench's initial blocks; on
  the earlier tree of this release the x64 build took 4,783 s and the bonded
  one 3,065 s, against 2,127 s and 3,127 s on an earlier tree still, whose
  run took 82 minutes in all. Why the x64 build grew was not traced, and
  the run was not made on an idle machine. The estimate of Verification (Run
  time on two cores) was not made again for the tests added to the
  simulator subset. Its subsets leave to ``make regress`` the two-die tests
  that README names, the mixed-build coverage bench with its cover
  point ``c_fail_build``, the Verilator lint of the bonded crypto build and
  the mutant rows proved by equivalence.
- ``make regress`` on this tree: its simulator, mutant and bonded crypto
  lint parts were run on their own (``make regress-steps
  REGRESS_STEPS="test mutants lint-verilator-bonded-crypto"`` on four cores,
  on the RTL of this tree before the layout settings and document commits).
  All three passed. In the simulator part all 344 tests of
  ``dv/tests.txt`` ran: 340 passed and the four listed failures failed as
  listed. ``top_crypt_det_latency`` passed in 916.8 s (882.1 s of processor
  time, against its limit of 900 s). The mutant part caught or proved 114
  rows, with the two waived rows. The coverage part was not run, because on
  the earlier tree of this release it held most of the job slots and did
  not finish, so no line, branch or cover-point figure of ``make regress``
  was measured on this tree; the coverage subset of continuous integration
  is the item above.

- Coverage of the bonded build was measured over its unit tests and 18 of
  its 36 two-die tests (``dv/coverage/run.py`` with ``--by-file``), not over
  every test. The new files with line or branch points
  (``rd2d_bond_xbar``, ``rd2d_proto_turn``, ``rd2d_train_seq_maps`` and
  ``rd2d_train_seq_restart``) reached 100% of lines and branches, and the
  lines changed for the bonded build 196 of 196 (23 excluded) and their
  branches 129 of 130. The missed branch is the x64 arm of a ``BONDED``
  select in ``rd2d_top``, which only the x64 tests reach. ``rd2d_proto_stack``,
  ``rd2d_proto_deal``, ``rd2d_proto_merge`` and ``rd2d_proto_bond`` hold only
  assignments and instances, which carry no line or branch points, so the
  target cannot be measured on them. 19 of the 20 bonded cover points were
  hit in that run, and ``c_fail_build``, the twentieth, in the coverage
  run of the mixed-build bench. ``c_held_deterministic`` and
  ``rd2d_proto_held`` were added after that run and were not measured in the
  coverage build of the full regression (see the item above). The simulator
  runs of ``top_bond_stack_errors_det``, which ``make regress`` runs,
  count held entries in deterministic mode. ``deskew_bond`` and
  ``deskew_bond_init`` did not run in the coverage build.
- Layout (``make pnr``): the two-stack protocol unit (``rd2d_proto_x128``)
  misses setup at WC by 52.2 ps (total -5,731.2 ps), so ``make pnr`` fails
  on it; it meets setup at BC and hold at both corners. The worst paths end
  at the registered valids of the B and AW send queues of both stacks, from
  ``i_link_rst_n`` through the read reset's next value, which runs across
  the 612 um die to the queues of both stacks, and on the fabric clock at
  ``o_s_axi_bid[7]`` (-17.9 ps). This is the best figure of this tree's
  attempts, which placed every macro by script beside its ports, registered
  the valids in the RTL and brought the clock ports to the middle of an
  edge; the unit missed by 190.6 ps at WC and 57.4 ps at BC before them, and
  by 87.6 ps after the first two. Forming the reset term beside each
  stack's queues was not tried ("Layout and sign-off", Results). The x64
  protocol unit now meets setup and hold at both corners.
- Synthesis of units alone under the unit constraints misses some paths
  that their layouts meet (``make synth`` and ``make synth-bonded``). On the
  link clock ``rd2d_proto`` misses by 14.8 ps from the R queue's pop to the
  read address of its macros, and with two stacks by 54.8 ps from the AW
  queue's pop to its Gray pointer; with two stacks it also misses the fabric
  clock by 92.3 ps, from a receive buffer's read pointer to the stream
  port's open flag (``u_stream.in_open_r``), a path that the earlier
  synthesis of the same RTL met. ``rd2d_flit_rx`` misses by 83.7 ps
  from its flit input to its B end registers, ``rd2d_eye_sweep`` by 17.4 ps
  from its drift step input to a lane's dwell count, and the bonded sequencer by 90.8 ps from its reset input. Synthesis
  of the units alone does not see the placement, and the layouts of these
  units (``make pnr``) meet setup. The slack of such paths moves by up to
  about 100 ps when logic elsewhere in the unit changes, because synthesis
  maps the unit anew.
- ``proto_sub_held`` fails on seed 1008 (not its listed seed), where long
  bursts fill the write table with the held IDs' writes and the W channel
  is busy in 5,445 of the round's 6,000 clocks, so only 116 writes complete
  behind the held IDs against the bench's threshold of 128. The threshold
  does not allow for such bursts. The port's own checks pass on that seed.
- The subordinate port's assertions do not check that each ID has exactly
  one oldest and one newest slot, that the free list holds distinct slots
  apart from the valid ones, or that a read's count of beats left reaches
  zero on its last beat. Faults planted there were caught by the bench's
  model, some of them only clocks later through another assertion.
- The subordinate port takes every B and R from the partner as the answer
  of its ID's oldest outstanding transaction. A B or last R beat of an ID
  with nothing outstanding, which a partner that keeps the protocol never
  sends, lowers the count of outstanding transactions without freeing a
  slot. Only the port's assertions, in simulation, see it.
- Layout: the two-stack protocol unit (``rd2d_proto_x128``) needs a core
  utilization of 28% and a hold repair margin of 25 ps to route cleanly and
  meet hold, the flit transmitter, the bonded deskew unit and the x64
  protocol unit a hold repair margin of 25 ps to meet hold at BC, and the
  flit transmitter buffers only on its inputs to meet the 186 ps that the
  port budgets leave its path from ``i_flit_en`` to ``o_marker_sent``. The
  macros of both protocol units are placed by script, with their send
  queues' ports beside them (Layout and sign-off, Macros of the protocol
  units). The script is written for these two units' RAMs and names; a
  change of their RAM sizes, names or number of stacks needs it changed
  too. Each setting was made after a layout missed.
- The port budget table (``syn/unit_split.tcl``) was written by ``make
  port-budget`` from the tree before the send queues' valids were
  registered and the subordinate port's age path was shortened, and was not
  written again, so it does not follow this tree's synthesized tops. Every
  unit is laid out against the table as it stands, whose splits still add up
  to at most one period along every path. The valids now leave the protocol
  unit from a register, which would move their split, and those of the
  packer, earlier if the table were written again.
- The registered valids of the send queues (``rd2d_async_fifo``) were
  checked against the combinational valids of the earlier tree outside the
  repository: a comparison of both FIFOs side by side in the simulator, with
  random pushes, pops and resets of either side, showed no difference in
  any output over 80 runs of 200,000 read clocks and four of 5,000,000, at
  both parameter sets of the send queues, and caught the faults planted to
  test it; a bounded proof of the same comparison passed 400 steps for the
  queues held in registers, and 251 steps for the banked queues, whose
  step 252 was undecided when it was stopped. The FIFO's own assertion
  compares the register with the old expression in every simulation. The
  registered valids have no reset of their own: before the first link clock
  edge they are unknown, and from that edge on, while the read reset is
  held, they are 0. No second designer reviewed the change.
- Clock crossing of the registered send-queue valids: the valid register
  takes the first stage of the write pointer's two-stage synchronizer
  (``o_q_next`` of ``rd2d_sync``) through a Gray compare and a select, in
  parallel with the synchronizer's last stage. That stage can be
  metastable, so the valid register has a clock less that logic's delay to
  settle, not a whole clock, and it can settle to the new pointer while the
  last stage keeps the old one for a clock. The valid then rises a clock
  before the synchronized pointer, as it would had the first stage caught
  the new pointer a clock earlier, and the entry was written before its
  pointer left the write side, so no data is read early; but the mean time
  between failures of that crossing is shorter than that of a plain
  two-stage synchronizer and was not worked out. A third synchronizer stage
  would restore it at one more link clock of queue latency, which was not
  built.
- The replay unit testbench and the replay unit proof hold ``i_chk_force``
  low, so the replay unit's handling of a forced drop (no accept, a NAK,
  the ack still taken) is checked only by the ``flit_rx_lock`` tests, which
  pair it with two receivers, and by the bonded two-die tests in
  deterministic mode. Those two-die tests do not report how many flits
  they forced.
- The training unit testbench checks only that the calibrate request and
  done are low when the rate step ends, not that a handshake took place, so
  mutant ``M35`` (the request never rises) is caught only by the two-die
  test ``top_drift_headroom``, which its row names.
- The gate-level ``make gate`` run of the synthesized top takes about 15
  minutes of processor time (856 s on an earlier netlist), so it runs
  outside continuous integration. It and ``make xstart`` passed on the
  netlist of the x64 top of the tree before the send queues' valids were
  registered and the subordinate port's age path was shortened, and were not
  run on this tree's netlist. Neither was run on the bonded top.
- ``top_bond_dr13`` failed in the coverage build because Verilator shares
  the locals of an automatic task between forked calls, so the request watch
  of die A read die B's ports. That watch, ``watch_beats`` of the bonded
  target tests and ``bond_watch_codes`` of the bonded drift test now read
  the ports through the environment, and the drift watch keeps its state per
  die and module. In the simulator (``make test``) ``top_bond_dr13`` passed
  with seed 212 after its change, and ``top_bond_drift`` (seed 117) and the
  four ``top_bond_det_latency`` tests (seeds 207 to 210) after theirs. None
  of the bonded tests that use the three watches was run in the coverage
  build, where none of them runs in continuous integration.
- The crypto receive unit has not been synthesized in full, so its timing at
  533 MHz and its area are not known. It holds 17 AES-256 pipelines and
  seven GHASH units, and ``make synth-crypt`` measured one GHASH unit at
  69,043 um2.
- A flit names the key set of streams 1 to 3 only when it holds their slots,
  but a stream's GHASH also takes the header blocks of the epoch's earlier
  flits, whose key set is learned only at the stream's first slot. The
  receive unit therefore runs a GHASH unit for each key set of each of these
  streams and keeps the result of the set that the stream names, while
  stream 0, whose set every secure flit names, has one.
- A key-set bit that would switch a stream while the receive unit still keeps
  the old set for earlier epochs is taken as an integrity failure, because
  the key engine cannot follow a second switch before the retirement. The
  specification's table of errors does not list the case.
- After an integrity failure the receive unit goes on decrypting, but a
  failure at a key-set bit or at the epoch limit leaves its counters and
  epoch index undefined, so the plaintext of later flits is wrong until the
  link reset. None of it is committed, because the checked pointer stops.
- The receive unit does not check the reserved bits 103:98 of a MAC slot, and
  it passes ``TAG_S_*`` slots of a flit whose ``sstream`` is 0 in clear,
  without an integrity failure.
- The receive unit is in no two-die test or proof, and its mutant rows are
  not run in continuous integration. Its line and branch coverage is not
  measured, because Verilator's C++ of its bench was still compiling after
  33 minutes and ``crypt_rx`` is left out of the coverage build.

- Key commits: a second write of word 8 of a key set while the set's first
  commit is still queued in the register file joins that commit, so the
  second commit is neither handed on nor refused with ``KEY_REFUSED``, and
  the set is loaded with the words as they stand when it is handed on. Only
  software that commits one set twice before the key engine has taken the
  first commit meets this. The unit test does not commit a set that is
  still queued.

- The MAC slots of a flit and the remainder of a straddling beat take up to
  12 slots. When they take 10 or more, the packer packs at most one AW
  request, at 11 or more also at most one AR request, and at 12 no early B
  slot, so that the first beat still starts by slot 14. The B slot then goes
  in a free slot or in the next flit, one flit later than the B rule of
  Messages in the Raritan-D2D interface asks.
- An invalid transmit key set holds its stream only while the stream is
  secure, because a clear stream uses no key. A stream beat that names
  stream 0 is packed as stream 1. The protocol unit never sends one.
- The key switch pulse of the packer (``o_tx_switch``) is not a register. It
  is formed from the key engine's pending flags and the packer's epoch state,
  and the key engine must take it in the same link clock, as
  ``rd2d_crypt_key`` does.
- The timing margin of the send unit with ``CRYPTO`` of 1 (see "Crypto send
  side" in Verification) is not proven against the next change, because
  synthesis moves it by tens of ps between small changes.
- The drain ends at the first link clock at which the packer's flit
  register, the replay buffer (``i_replay_empty``) and the send unit
  (``i_send_empty``) are all empty. The send unit's empty flag must therefore
  fall in the clock after it takes a flit. This was tested only with the
  bench's own model of the send unit.

- Crypto build, integrity failure: the failed stream's ``SBM_CTR``
  messages carry the failure bit in one counter exchange only, and the bit
  is cleared once the last of them has been handed to the sideband. A later
  exchange could otherwise reach the partner after software has loaded its
  fresh keys and invalidate them again. If the sideband session is lost
  before the partner has taken those messages, the partner keeps the keys
  of the stream and refuses a commit into them until its link domain is
  reset.
- Crypto build: each die applies the agreed settings and the bypass once
  its own check in ``TS_AGREE`` has passed. When the partner's check fails
  in the same attempt, ``REG_CRYPT_STATUS.SECURE`` and ``BYPASS`` show the
  setting that this die took, also in ``TS_FAILED``, until a later
  link-layer init decides again. No flit is packed under it meanwhile.
- Crypto build: the sequencer reads the next sequence number of each stack
  when it sends ``SBM_CRYPT`` in ``TS_AGREE``. It relies on the packer
  packing nothing between that point and ``TS_ACTIVE``.

- The crypto path of ``rd2d_flit_rx`` keeps the late flags of at most 32
  accepted flits whose plaintext writes are not yet done, so the receive
  crypto unit must return each flit within 30 link clocks of its accept.
  The check of a flit compares the low 8 bits of the checked pointer with
  the count of committed flits, so at most 255 accepted flits may wait for
  their commit. Deterministic release times each flit by the accepts of
  the last 256 link clocks, and a flit takes the delay in force when that
  window was last empty, so ``OFFSET`` and D must not change between two
  accepts less than 256 link clocks apart. All three hold when the receive
  side keeps the specification's 20 link clocks and ``OFFSET`` and D change
  only in a training, and an assertion of ``rd2d_flit_rx_release`` checks
  each.

- Stream classes of the crypto build: after a fabric reset the stream input
  takes no packet before the agreed matchers have crossed to the fabric
  side, but no test fails without that wait. The crypto benches of the
  protocol unit (``proto_crypto``, ``proto_crypto_slow_link`` and
  ``proto_x2_crypto``) passed with it removed, and the two-die tests were
  not run that way.

- Send unit of the crypto build (``rd2d_crypt_tx``): the header names the
  key set of stream 0 and of the stream whose slots the flit holds, but not
  that of another secure stream. The GHASH of stream 1 to 3 needs the hash
  key of the stream's set from the first flit of the epoch in which it is
  secure, which may come before the first flit with its slots. The unit
  therefore takes the set of the last flit that named the stream, and the
  other set when the stream's counter is back at 0 in a later epoch, because
  only a key switch restarts a counter. This is wrong in one case: a key
  switch made after a reset of the link domain before the stream has carried
  a secure slot, since no flit has named its set and the counter is 0 before
  and after the switch. The
  header blocks of the flits before the first slot of that epoch are then
  hashed under the old set and the MAC is wrong. The assertion
  ``a_inferred_set`` fires in simulation in that case. The specification
  does not say how the receiver finds the set for those header blocks
  either. ``crypt_tx`` switches a stream only after it has carried a secure
  slot since its last switch, because the receiver must have followed one
  switch before software can prepare the next, so it does not reach this
  case.
- Send unit of the crypto build: it was not synthesized whole. It holds
  about 3 million cells, mostly the 17 AES-256 pipelines and the four GHASH
  units, and has no parameter that makes it smaller. With those units left
  as black boxes, its own logic meets 533 MHz at the slow corner with
  +314 ps (``make synth-crypt-boxes``), but the paths into and out of the
  boxes are then timed against the synthesis tool's estimate of their pins
  (``tools/README.rst``), not against the units. The paths that cross them
  are the counter-block and round-key selection at the input, the
  per-stage choice of round key, which enters each round at its last XOR,
  and the keystream XOR, MAC fill and FIFO write after the last round.
- Send unit of the crypto build: each stream has its own GHASH unit, whose
  16 block multipliers form most of its area. Streams 1 to 3 never carry
  slots in the same flit, so they could share one set of block multipliers,
  each keeping its own chains and a multiplier for its header block. This
  was not built.
- The two-die testbench reads each die's ``o_phy_rate`` while the link
  reset is still low, before the sequencer's rate register has taken its
  reset value. The link clock takes its first period from it, and a PHY
  model that sees the rate change draws a new ready delay from the test's
  random stream. The start state that ``make test`` draws for ``rd2d_top``
  therefore moves the reset release and the order of these draws, and with
  them the link-up cycle and the traffic on the wire, even where no
  register of the design relies on its start value. A result that
  changes with the start state, or with a change that only moves registers
  between modules, does not by itself show a fault of the design.
- Two-die testbench: the register agent of a die is shared by the test and
  the bench's status poll, and a process that waits for the agent can lose
  every turn to one that starts its next access as soon as its last one
  ends. A test that reads registers back to back therefore holds off the
  poll, which can then miss a short stay in a training state, and the
  watchdog can take a die that is making progress for one stalled. The
  crypto key loading leaves 16 sideband clocks between its reads for this
  reason, but ``remote_access`` still reads ``REG_RMT_STATUS`` back to back
  while an access is busy.
- ``top_crypt_straddle_hold`` takes a stream-1 beat as straddling the
  retrain when the flit just before the number that ``SBM_CRYPT`` announces
  holds only MAC slots and a stream-1 remainder. A flit packed before the
  retrain holds the same when nothing else was eligible, and flits packed
  but not yet sent before the retrain go out as DATA after it, so the
  crypto scoreboard cannot tell which of the two it saw. Such flits occur
  away from a retrain too (one B->A on seed 333), so the test can count a
  straddle that did not happen and pass without running the case.

Failing tests
=============

The crypto tests below fail on the tree that wires the crypto units into
``rd2d_top``, each run once on its listed seed (``make test``).

- ``top_crypt_bond_linkup``: link-up takes 106,831 and 106,842 link cycles
  in the bonded crypto build, against the 90,000 of the link-up requirement.
  The counter exchange adds 17 sideband messages per die in ``TS_AGREE``.
  Every other check of the test passes (the x64 crypto build links up in
  83,800). It fails with the message ``link-up expected within 90000 link
  cycles``.
- ``top_crypt_bond_traffic``: link-up in 107,091 and 107,102 link cycles
  against 90,000, as above, with the message ``link-up expected within 90000
  link cycles``. Every other check passes.
- ``top_crypt_bond_flit_errors``: link-up in 107,091 and 107,102 link cycles
  against 90,000, as above, with the message ``link-up expected within 90000
  link cycles``. Every other check passes.
- ``top_crypt_every_epoch``: 32 retrains with saturated secure traffic, one
  per ``EPOCH`` value, run past the processor-time limit of a test (900 s),
  so the run ends with the message ``timeout`` and no verdict of its checks.
- ``top_crypt_det_latency``: 20 retrains with every stream secure take
  880 to 1,070 s of processor time on a loaded machine, at the limit of a
  test (900 s), so a run can end with the message ``timeout`` and no verdict
  of its checks. In ``make regress`` on this tree it passed with 882.1 s of
  processor time.

Failing in the coverage build
=============================

- ``top_latency_channels``: under Verilator the test's prediction of the
  B->A R and stream deliveries comes out as time 0 in some rounds at x64 and
  at x32, because the rising fabric edges that it logs for die A do not
  reach the predicted delivery, while the same test passes in the simulator
  on every delivery. The design is not suspected, since the measured
  latencies are those of the simulator run, but the cause in the testbench
  was not found. It fails with the message ``expected delivered at 0 from
  the stages of Low-latency mode``. It is not in the coverage subset of
  continuous integration.

Mutants that cannot be caught
=============================

Twenty rows of the mutant table change no behaviour at the ports of the
top or of their unit, so no test can catch them. Seventeen were proved
equivalent, one is caught by a unit test since the specification defines the
routing that it changes, and two are waived.

- ``M80``: proved equivalent by ``dv/mutants/M80.eqy``, which ``make
  mutants`` runs. The fault replaces the decrement ``1'b1`` of the due count
  of the crypto release with ``2'b1``, which is the same value.
- ``M88``: proved equivalent by ``dv/mutants/M88.eqy``, which ``make
  mutants`` runs. The fault changes the due flag of the release queue in the
  build with ``CRYPTO`` of 0, where only the crypto path reads it.
- ``M82``: proved equivalent by ``dv/mutants/M82.sby``, which ``make
  mutants`` runs. The fault changes the reset value of the empty-window flag
  of the crypto release, which is read in the first clock after a reset or a
  link reset. Both values give a due count of zero there, and the tap that
  the flag loads differs only if a flit is accepted in that clock with a
  delay above 3. The release queue alone shows this difference, but the
  receiver accepts no flit in that clock, because both resets empty its check
  stage. The proof is made on the whole receiver with the crypto path built.
  It compares every register of the two copies but the flag in the first
  clock after either reset and the tap in the second. The queue memory is cut
  out and both copies read the same data from it, and the data registers that
  no reset sets start from the same value in both copies.
- ``M14``: proved equivalent by ``dv/mutants/M14.eqy``, which ``make
  mutants`` runs. The fault lets the sideband engine reload its
  received-message register while it holds no message, and the proof
  compares every engine output while the message is valid.
- ``M20``: proved equivalent by ``dv/mutants/M20.eqy``, which ``make
  mutants`` runs. The fault replaces the increment ``1'b1`` with ``2'b1``,
  which is the same value.
- ``M25``: proved equivalent by ``dv/mutants/M25.eqy``, which ``make
  mutants`` runs. The fault changes the reset value of the sideband engine's
  stored-reply flag, which is written before any read that needs it.
- ``M58``: proved equivalent by ``dv/mutants/M58.eqy``, which ``make
  mutants`` runs. The fault runs the shift-rows loop of
  the AES round over a fifth column, whose writes fall outside the state and
  are dropped.
- ``M59``: proved equivalent by ``dv/mutants/M59.eqy``, which ``make
  mutants`` runs. The fault runs the key-word loop of
  the key expansion over a fifth word, whose write falls outside the round
  key and is dropped.
- ``M72`` and ``M73``: proved equivalent by ``dv/mutants/M72.eqy`` and
  ``dv/mutants/M73.eqy``, which ``make mutants`` runs. Each runs a loop of
  the GHASH unit one step past its array, whose extra write is dropped. The
  proofs read the multipliers as black boxes.
- ``M99``: proved equivalent by ``dv/mutants/M99.eqy``, which ``make
  mutants`` runs. The fault runs the loop that marks the named stream's
  slots in the crypto receive unit over a sixteenth slot, whose write is
  dropped. The proof reads the cipher pipelines and the check stage as black
  boxes and took about ten minutes on two slots.
- ``M95``: proved equivalent by ``dv/mutants/M95.sby``, which ``make
  mutants`` runs. The fault writes the last sequence number of the epoch
  record that the receive check stage is filling at every valid flit and at
  every clock whose stale end flag is set, not only at the epoch's last flit.
  Record ends are read only from the MAC pointer up to the write pointer, and
  the write pointer leaves a record only at its last flit, whose write is the
  same in both copies. The proof compares every register of the check stage
  and the record ends in that range. The GHASH units are cut out and both
  copies read the same hashes, which holds because the inputs of the units
  follow from the failed flag and the inputs of the stage. The records and
  the other data registers that no reset sets start from the same value in
  both copies.
- ``M46``: proved equivalent by ``dv/mutants/M46.eqy``, which ``make
  mutants`` runs. The fault sets ``BEATS`` of the B channel's deal turn,
  whose LAST input is tied high, so the turn still changes stack after every
  entry.
- ``M45``: caught by ``bond_xbar``. The fault sets the crossbar's
  shared-transmit flag at reset, so during a link-domain reset and in the
  clock after it both stacks are routed through module 0's slots. The
  specification requires split routing in those clocks (Raritan-D2D
  interface, "Placement of the stacks"), and the crossbar's unit test checks
  every stack's flit enable, transmit flit and received flit there on a
  crossbar with driven ports. At the top the fault is still not
  seen, because in that clock the sequencer names ``PLACE_SPLIT`` and the
  lane maps send PRBS.
- ``M44``: proved equivalent by ``dv/mutants/M44.sby``, which ``make
  mutants`` runs. The fault loads the sent-map register of
  ``rd2d_train_seq_maps`` in every clock but the one in which the receive
  maps are set. The maps unit alone shows the difference, so the proof is
  made on the whole sequencer, in the x64 and the bonded build. It compares
  the sequencer of the design with that of the faulty copy, both run from
  reset with the same inputs, and proves by induction over 4 steps that
  every output and register stays equal but the sent maps, and the data
  registers without a reset while they hold no loaded data. The
  induction rests on a second property of each copy, also proved, that the
  sent maps equal the maps they are built from while they can be read.
  The equivalence checker gave no answer for this row within 1,500 s.
- ``M21``: waived as equivalent. The fault changes the reset value of
  ``b_drop_r`` in ``rd2d_flit_rx``, which is read only together with
  ``b_valid_r``. Both are cleared by the same reset and loaded again in the
  first cycle after it, so the value is never observed. A miter of the
  receiver built like the one of ``M44`` was tried and did not close. Its
  counterexamples came from the stage registers and the release buffer,
  which no reset sets and which start from different values in the two
  copies, and not from the faulty flag.
- ``M105``: proved equivalent by ``dv/mutants/M105.eqy``, which ``make
  mutants`` runs. The fault compares the credit of a depth field with the
  largest credit by ``>=`` instead of ``>``, which gives the largest credit
  in both arms when the two are equal.
- ``M106``: proved equivalent by ``dv/mutants/M106.eqy``, which ``make
  mutants`` runs. The fault replaces the ``1'b1`` added to a depth field
  with ``2'b1``, which is the same value.
- ``M111``: waived as equivalent. The fault sets the settle flag of the
  packer's epoch unit at reset, which blocks the packer for the first clock
  after a reset of the link domain or of the link layer. The packer loads a
  flit only while the link is active, and every such reset comes before
  ``TS_ACTIVE``, so that clock never packs a flit.
- ``M27``: proved equivalent by ``dv/mutants/M27.sby``, which ``make
  mutants`` runs. The fault changes the reset value of the sequencer's
  capabilities-resend flag, which is read only in ``TS_CAPS``. Every path
  into ``TS_CAPS`` passes ``TS_SB_UP``, which clears the flag. The proof is
  the one of ``M44`` with the flag compared only in ``TS_CAPS``.
