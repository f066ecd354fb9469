============
Known issues
============

Each item below is a feature not yet built, a missed target, a weakness or a
failing test, with its reason. An item for a failing test starts with the
test's name as a literal, and the test runner reports that test without
failing the run.

Features not yet built
======================

Every feature of the requirements is built. Of the later work, the bonded
build (``MODULES`` of 2) is specified in the interface document, section
Bonded build, and its deal and merge turns are checked by the bonded
protocol model, but the RTL builds only the x64 build and no test runs x128.

Missed targets and weaknesses
=============================

- Timing margin: the full-size top meets the link clock at the slow corner
  with 65 ps (``make synth``), the fabric clock with 81 ps and the sideband
  clock with 2,321 ps. Earlier trees moved by up to 100 ps between small
  changes, because synthesis trades slack for area against its own estimate,
  so 65 ps does not prove that the next change keeps the link clock met.
- Layout (``make pnr``): the units are laid out one by one, and no layout
  of the whole top was made. No DRC or LVS beyond the router's own checks,
  antenna or IR-drop analysis was run. The ASAP7 RAM macros have typical
  timing only, so they are not timed at the true corners.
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
- Tests not covered: continuous integration runs every unit test but only a
  marked subset of the two-die tests (in the simulator and, a smaller one, in
  the coverage build), and each error-path test on one seed. Every test runs
  under ``make regress``. The runs on further seeds are given in the
  verification summary.
- The macro build runs in three tests of ``dv/tests.txt``
  (``flit_rx_macros``, ``flit_rx_release_macros`` and
  ``top_traffic_macros``). Every other test runs the RAM wrapper on its flop
  arrays.
- The transmit FIFO rows are written every cycle to keep the fabric push off
  the row enables, which costs dynamic power on the AW, AR and B queues.
- In the specified bonded build, deterministic mode makes every drop of a
  recovering stack drop the other stack's flit too, so a stack that has
  recovered advances about one flit per NAK round trip until the other
  recovers. The cost has not been measured, because the bonded build is not
  built.
- The gate-level ``make gate`` run of the synthesized top took 98 minutes, so
  it runs outside continuous integration. It was last run on the netlist
  before this release's timing and reset fixes and was not repeated on the
  current one (``make xstart`` was, and passes).
- ``top_reset_sideband_a`` and ``top_reset_sideband_b`` do not check that the
  sideband comes back up after the reset. ``top_reset_first_access`` checks
  it (within 6,400 sideband clocks, about 3,140 seen).

Failing tests
=============

Every test of ``dv/tests.txt`` passes in the simulator.

Failing in the coverage build
=============================

The tests below pass in the simulator but fail in the Verilator build of
``make coverage``, which starts every register from a random value and has its
own random stream. Their items apply to the coverage run alone, so they never
excuse a failure under ``make test``.

- ``top_reset_first_access``: with seed 94 the coverage build resets die B
  (the simulator picks die A). After die B's first sideband-domain reset
  (126.72 us) its ``REG_CNT_CRC`` and ``REG_CNT_REPLAY`` still read 0, where
  the flit corrupted each way during the reset must be counted, and its
  ``REG_LINKUP_CYCLES`` reads 0 in the test's back-to-back reads although the
  same register read 63,133 after link-up. Not analysed, so a fault of the
  design's status path on die B is not ruled out.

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
