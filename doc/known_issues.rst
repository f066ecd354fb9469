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
- ``make coverage`` has not finished a full run. Under Verilator 30 of 39 unit
  tests and 11 of the 26 two-die tests ran, and all passed. Merged, they
  reach 93.0% of lines and 96.5% of branches of ``rtl/`` and 41 of 58 cover
  bins. The register, deskew and protocol-case unit tests, ``top_retrain``
  and the two-die tests listed after ``top_latency`` were not part of that
  figure, so the failure causes, the lower rates, x32, drift wraps and
  resets alone are still open. Each two-die test took about 4.5 CPU minutes
  under Verilator.
- The cover point for late flits in deterministic mode cannot be hit while
  the release queue is not built, so ``make coverage`` fails on it.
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
  bijection of the lane map is checked only by simulation and its assertion,
  and ``make formal`` fails in continuous integration.
  The replay and credit proofs are bounded (depths 36 and 8), not
  unbounded.
- ``rtl/rd2d_train_seq.sv`` holds about 800 lines of logic, past the
  600-line guideline for one file.
- Without coverage and formal, continuous integration took 10 minutes on 8
  cores. Each top-level test trains both dies first, so on 2 cores it will
  take about four times as long. On a heavily loaded 8-core machine the
  two-die coverage bench took 12 minutes to build and ``make formal`` took 22
  minutes, 15 of them in the lane-map proof's time limit, so the half-hour
  aim is not shown to be met.

Failing tests
=============

- ``top_det_link_reset``: after a link-domain reset of die A in deterministic
  mode, flits into die A are committed as in low-latency mode (about 44 fabric
  clocks before their commit cycle) until the next retrain, although
  ``LAT_DET`` and ``OFFSET`` still read back as written.

Mutants that cannot be caught
=============================

Five rows of the mutant table change no behaviour at the ports, so no test
can catch them. Three were proved equivalent and two are waived.

- ``M14``: proved equivalent. The fault lets the sideband engine reload its
  received-message register while it holds no message. A miter of the real
  and the faulty engine, comparing every output while the message is valid,
  was closed by the abc pdr engine of SymbiYosys. The run is not kept in the
  repository.
- ``M20``: proved equivalent. The fault replaces the increment ``1'b1`` with
  ``2'b1``, which is the same value. Yosys ``equiv_make``, ``equiv_simple``
  and ``equiv_induct`` on ``rd2d_proto_mgr`` and its faulty copy proved all
  7,865 equivalence points.
- ``M25``: proved equivalent. The fault changes the reset value of the
  sideband engine's stored-reply flag, which is written before any read that
  needs it. A miter closed by abc pdr showed every engine output equal. The
  run is not kept in the repository.
- ``M21``: waived as equivalent. The fault changes the reset value of
  ``b_drop_r`` in ``rd2d_flit_rx``, which is read only together with
  ``b_valid_r``. Both are cleared by the same reset and loaded again in the
  first cycle after it, so the value is never observed.
- ``M27``: waived as equivalent. The fault changes the reset value of the
  sequencer's capabilities-resend flag, which is read only in ``TS_CAPS``.
  The first cycle after reset runs ``TS_RESET``, which clears the flag. A
  bounded miter found no difference in 48 steps.
