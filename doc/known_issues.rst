============
Known issues
============

Each item below is a feature not yet built, a missed target, a weakness or a
failing test, with its reason. An item for a failing test starts with the
test's name as a literal, and the test runner reports that test without
failing the run.

Features not yet built
======================

Every feature of the requirements is built. The items below are missed
targets and weaknesses.

Missed targets and weaknesses
=============================

- Timing: the full-size top at the ASAP7 slow corner (``make synth``) misses
  the 1.875 ns link clock by 55 ps on 24 endpoints, all on the path from the
  AW transmit queue's read pointer in ``rd2d_proto`` through the credit check
  of ``rd2d_flit_tx`` into its credit counters and B-response batch. The
  fabric clock meets with 78 ps and the sideband clock with 2,145 ps. No
  sequencer path fails in the top, and ``rd2d_train_seq`` meets with 410 ps
  on its own constraints. Figures move by up to 100 ps between runs of the
  same tree, because synthesis trades slack for area against its own
  estimate.
- Layout (``make pnr``): the units are laid out one by one, and no layout
  of the whole top was made. No DRC or LVS beyond the router's own checks,
  antenna or IR-drop analysis was run. The ASAP7 RAM macros have typical
  timing only, so they are not timed at the true corners.
- Release 1.0 is not marked, because the timing and layout items above are
  open.
- ``make coverage`` rebuilds every test with Verilator, where a two-die test
  runs about ten times slower than in the simulator, so continuous
  integration takes over an hour against its half-hour aim, and ``top_drift``
  and the five ``top_det_latency`` tests are left out of the coverage run. The figures are in the verification
  summary.
- The proofs are bounded: the lane map at 5 steps, replay at 36 and credits
  at 8. The training proof shows by induction that no step outlives its
  timeout, but not that training reaches ``TS_ACTIVE`` or ``TS_FAILED``: a
  partner that keeps sending new capabilities can hold a die in
  ``TS_SB_UP`` and ``TS_CAPS``.
- With a reference-pulse period longer than the time from ``TS_PHY_RATE`` to
  the deskew step, a training can wait up to one period in ``TS_EYE``,
  because the deskew pattern starts only after a pulse has aligned the
  multiframe counter.
- The send-side row of the low-latency budget (2.05 to 2.91 link clocks) is
  stated for link and fabric clocks at 533 MHz only.
- Tests not covered: each error-path test runs on one seed.
- The tests run the RAM wrapper on its flop arrays. The mapping to the
  ASAP7 register-file macros and their simulation models is checked by lint
  of the macro build (``make lint``) and was run with the release and
  receive unit tests by hand, but no test in ``dv/tests.txt`` runs it.
- The transmit FIFO rows are written every cycle to keep the fabric push off
  the row enables, which costs dynamic power on the AW, AR and B queues.
- The gate-level ``make gate`` run of the synthesized top took 98 minutes, so
  it runs outside continuous integration.

Failing tests
=============

- ``top_det_link_reset``: after a link-domain reset in deterministic mode, one
  B response reached the fabric 4.71 fabric clocks after its commit cycle plus
  one link clock, outside the check's window of 2.00 to 4.00. The AW, AR and B
  crossings publish their write pointer one entry per link clock, so a second
  entry of one flit becomes visible a link clock later, and the testbench
  check does not model that.
Cover points not hit
====================

Each item names a cover point of the test plan that the coverage run misses.
``make coverage`` reports it and does not fail on it.

- ``c_fail_clk_cal``: sent by ``top_fail_clk_cal`` in the simulator, listed
  until a coverage run records it.
- ``c_fail_lane_map``: sent by ``top_fail_lane_map`` in the simulator,
  listed until a coverage run records it.
- ``c_fail_echo``: sent by ``top_fail_echo`` in the simulator, listed until
  a coverage run records it.

Mutants that cannot be caught
=============================

Five rows of the mutant table change no behaviour at the ports, so no test
can catch them. Three were proved equivalent and two are waived.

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
- ``M21``: waived as equivalent. The fault changes the reset value of
  ``b_drop_r`` in ``rd2d_flit_rx``, which is read only together with
  ``b_valid_r``. Both are cleared by the same reset and loaded again in the
  first cycle after it, so the value is never observed.
- ``M27``: waived as equivalent. The fault changes the reset value of the
  sequencer's capabilities-resend flag, which is read only in ``TS_CAPS``.
  Every path into ``TS_CAPS`` passes ``TS_SB_UP``, which clears the flag.
