============
Known issues
============

Each item below is a feature not yet built, a missed target, a weakness or a
failing test, with its reason. An item for a failing test starts with the
test's name as a literal, and the test runner reports that test without
failing the run.

Features not yet built
======================

- The deterministic release queue is not built, so deterministic mode commits
  flits as in low-latency mode, ``OFFSET_SMALL`` is never raised and
  ``REG_CNT_LATE`` stays 0. The deterministic-latency target (identical
  latency over 20 retrains at each rate) has not been measured.
- Line and branch coverage is not measured, and the testbench has not been
  built with Verilator. ``make formal`` is not part of continuous
  integration.
- Place and route (``make pnr``), equivalence of routed netlists and the
  gate-level test have not been run.

Missed targets and weaknesses
=============================

- Timing: the top-level synthesis at the ASAP7 slow corner (``make synth``)
  misses the 1.875 ns link clock inside the ``rd2d_deskew`` lanes, by 119 to
  178 ps over the runs made (the bit shifter and head-word compare into the
  scan step), and on paths from ``i_link_rst_n`` through the asynchronous
  FIFO's read valid into the packer. Closing the deskew path needs the scan
  step or the match moved by a cycle, which changes when lanes lock.
- A lane code that moves down across 0/63 leaves one transmitted bit out of
  the 32-bit word, so the word on which it applies is corrupted on that lane
  and its flit is replayed. Lane codes follow the clock code with a two-step
  lag so that the tracker's dither never causes such a move, but real drift
  in that direction costs one replay per lane crossing. The drift target "no
  drift-caused CRC errors" therefore holds only for drift that moves the
  codes up.
- If the first reference pulse after a link reset arrives after the deskew
  pattern has started, the parity of the transmit word count and the
  multiframe counter can differ, and a x32 link can then wait for its MARKER
  until the step times out.
- Drift of the lane codes by more than the deskew headroom between retrains
  relies on the headroom retrain, which no test drives.
- The target of 200 seeded PHY models for link-up time and eye-centre
  accuracy has not been run. The figures in the README come from single
  seeds.
- No test injects flit errors at x32.
- The lane-map proof (``formal/rd2d_lane_map.sby``) does not finish, so the
  bijection of the lane map is checked only by simulation and its assertion.
  The replay and credit proofs are bounded (depths 36 and 8), not
  unbounded.
- ``rtl/rd2d_train_seq.sv`` holds about 800 lines of logic, past the
  600-line guideline for one file.
- Continuous integration takes about 15 minutes on 8 cores, over the aim of
  10, because each top-level test trains both dies first.
- Verilator 5.052 crashes when it builds the sequencer's unit testbench with
  ``--timing``, so that testbench runs only in the simulator.

Waived mutants
==============

Two rows of the mutant table are waived because no test can catch them.

- ``M20``: equivalent. The fault replaces the increment ``1'b1`` with
  ``2'b1``, which is the same value, so the netlist does not change.
- ``M21``: equivalent. The fault changes the reset value of ``b_drop_r`` in
  ``rd2d_flit_rx``, which is read only together with ``b_valid_r``. Both are
  cleared by the same reset and both are loaded again in the first cycle
  after it, so the value is never observed.
