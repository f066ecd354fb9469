============
Known issues
============

Each item below is a feature not yet built, a missed target or a failing
test, with its reason.

- Drift tracking in the active state is not built.
- The deterministic release queue is not built, so deterministic mode commits
  flits as in low-latency mode, ``OFFSET_SMALL`` is never raised and
  ``REG_CNT_LATE`` stays 0.
- Degrading to x32 when more than four lanes fail is not built.
- Rate change by retrain is not built.
- Remote register access over the sideband is not built.
- Line and branch coverage, formal proofs and mutant runs are not set up.
- Layout targets have not been run.
- At x32 the MARKER can start only on an even transmit word count, so the
  deskew pattern must start on an even multiframe count. Until the sequencer
  ensures this, a x32 link can wait for its MARKER until the step times out.
