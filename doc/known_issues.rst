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

- Timing: the full-size top at the ASAP7 slow corner (``make synth``) meets
  the 1.875 ns link clock with 54 ps, the fabric clock with 43 ps and the
  sideband clock with 2,231 ps. The worst link path runs from the R send
  queue's read pointer through the packer into the B credit counter of
  ``rd2d_flit_tx``. No sequencer path fails in the top, and
  ``rd2d_train_seq`` meets with 410 ps on its own constraints. The unit
  ``rd2d_retry`` misses by 13 ps on its own constraints (``i_ll_ctrl`` to the
  pack-ready register), the best of two attempts. Figures move by up to
  100 ps between small changes of the tree, because synthesis trades slack
  for area against its own estimate.
- Layout (``make pnr``): nine of the eleven units route with no DRC
  violation, no unrouted net, no negative setup or hold slack at either
  corner, and an equivalence proof of the routed netlist. ``rd2d_retry``
  misses hold after layout (-93.5 ps at BC, -128.6 ps at WC) on paths from
  its inputs into the replay RAMs, and ``rd2d_proto`` did not finish global
  routing after about 82,000 hold buffers were added. Both come from input
  delays timed against the ideal clock while the registers sit 350 to 700 ps
  down the clock tree. No layout of the whole top was made, and no DRC or LVS
  beyond the router's own checks, antenna or IR-drop analysis was run. The
  ASAP7 RAM macros have typical timing only, so they are not timed at the
  true corners.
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
- Tests not covered: a lane that fails correlation by carrying a shifted copy
  of another lane's pattern (only crossed lanes are modelled). Each
  error-path test runs on one seed.
- The transmit FIFO rows are written every cycle to keep the fabric push off
  the row enables, which costs dynamic power on the AW, AR and B queues.
- The gate-level ``make gate`` run of the synthesized top took 98 minutes, so
  it runs outside continuous integration.

Failing tests
=============

- ``top_failed_lanes``: passes in the simulator, but in the coverage build,
  whose random stream differs, die A answered a read of ID 1 with SLVERR
  after entering ``TS_FAILED`` while an older read of ID 5 was still
  outstanding, where the link-reset completions must follow read issue
  order. The run has not been analysed, so the fault may be in the design or
  in the test's order check.
- ``top_timer_retrain``: passes in the simulator, but in the coverage build,
  which starts every register from a random value, the assertions
  ``a_write_in_range`` and ``a_rdptr_step`` of die B's protocol unit fail at
  the first clock edge (700 ps), before the reset has taken effect. The run
  has not been analysed.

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

- ``fail_cg.fail_reason.clk_cal``: no two-die test makes clock calibration
  fail, because the PHY model has no fault of the track lane. The unit test
  ``clk_cal`` drives the failure inside the unit.
- ``fail_cg.fail_reason.lane_map``: ``SBM_FAIL`` with the lane-map reason is
  sent only in ``top_failed_lanes``, which fails in the coverage build (see
  the failing tests).
- ``fail_cg.fail_reason.echo``: no test makes a map echo differ from the
  map. A corrupted echo is dropped by the sideband CRC, and the partner
  applies the map it received, so the testbench cannot produce one.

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
