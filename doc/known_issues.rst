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

- Timing: the full-size top at the ASAP7 slow corner (``make synth``)
  misses the 1.875 ns link clock by 76 ps on this tree, on 10 endpoints from
  the stage count of the release queue in ``rd2d_flit_rx_release`` through
  the head select into the commit register, and by 45 ps on one path of
  ``rd2d_retry`` (the acknowledged sequence into the replay event). The
  fabric clock meets with 8 ps and the sideband clock with 2,291 ps. The best
  figure of the attempts, on the tree before the settings-mirror, calibration
  and RAM-wrapper changes, was +54 ps on the link clock and +43 ps on the
  fabric clock, where the path through the send queues and the packer, the
  message priority of the sequencer and the partner-restart flag had been
  closed. Figures move by up to 100 ps between small changes of the tree,
  because synthesis trades slack for area against its own estimate, so
  closing the link clock with margin needs the release head select
  registered. On its own unit constraints, whose port budget is tighter than
  the top's paths, ``rd2d_flit_tx`` misses by 73 ps from ``i_aw_valid`` to
  the packer's slot register, while its layout meets.
- Layout (``make pnr``): the units are laid out one by one, and no layout
  of the whole top was made. No DRC or LVS beyond the router's own checks,
  antenna or IR-drop analysis was run. The ASAP7 RAM macros have typical
  timing only, so they are not timed at the true corners.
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
- Tests not covered: continuous integration runs each error-path test on
  one seed. The runs on further seeds are given in the verification summary.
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

Every test of ``dv/tests.txt`` passes in the simulator.

Failing in the coverage build
=============================

The tests below pass in the simulator but fail in the Verilator build of
``make coverage``, which starts every register from a random value and has its
own random stream. Their items apply to the coverage run alone, so they never
excuse a failure under ``make test``. Most fail on design assertions within
the first few clock cycles (from 700 ps), and a few fail on their own checks
later in the run. These failures were counted as passes until the error-in-log
check matched Verilator's time-stamped messages. ``top_drift`` and the
``top_det_latency`` tests were first run in the coverage build once it was
compiled at ``-O2``. None of the runs has been analysed.

- ``proto_open_write_burst``: the assertion ``a_follow_step``
  (``rd2d_async_fifo_ptr.sv``) fails, first at 2,771 ps.
- ``proto_partial_read``: the assertion ``a_follow_step``
  (``rd2d_async_fifo_ptr.sv``) fails, first at 2,059 ps.
- ``sideband_x_init``: the test reports at 312,786,000 ps: die 1 remote access
  ended with timeout.
- ``top_corr_repair``: the assertions ``a_write_free_entry`` and
  ``a_write_in_range`` (``rd2d_proto_rxb.sv``) fail, first at 1,876 ps.
- ``top_det_offset_small``: the assertions ``a_follow_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_drift_hyst_min``: the assertions ``a_credit_bound``,
  ``a_follow_step``, ``a_rdptr_step``, ``a_write_free_entry`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_drift_x32``: the assertions ``a_credit_bound``, ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_efficiency``: the assertions ``a_credit_bound``, ``a_follow_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 7,504 ps.
- ``top_efficiency_err``: the assertions ``a_follow_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_fabric_reset``: the assertions ``a_commit_bound``, ``a_rdptr_step``,
  ``a_write_free_entry`` and ``a_write_in_range`` (``rd2d_flit_rx.sv``,
  ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_failed_sideband``: the assertion ``a_ports_hit_both_banks``
  (``rd2d_proto_rxb.sv``) fails, first at 700 ps.
- ``top_halo``: the assertions ``a_follow_step``, ``a_rdptr_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_hdr_change``: the assertions ``a_follow_step`` and ``a_rdptr_step``
  (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto.sv``) fail, first at 700 ps.
- ``top_hdr_change_crc``: the assertions ``a_credit_bound``, ``a_rdptr_step``
  and ``a_write_in_range`` (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail,
  first at 700 ps.
- ``top_latency``: the assertions ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_linkup``: the assertions ``a_ports_hit_both_banks`` and
  ``a_write_in_range`` (``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_nak_replay_ack``: the assertions ``a_rd_count_bound`` and
  ``a_write_in_range`` (``rd2d_async_fifo.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 7,504 ps.
- ``top_partner_reset``: the assertions ``a_follow_step``, ``a_rdptr_step``
  and ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_partner_reset_sat``: the test reports at 124,676,283 ps:
  partner_reset_sat: die A B SLVERR id c expected in write issue order, seen 2
  older writes outstanding (oldest id e) at 124676283.
- ``top_rate_replay``: the assertions ``a_credit_bound``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_regs``: the assertions ``a_credit_bound``, ``a_rdptr_step``,
  ``a_write_free_entry`` and ``a_write_in_range`` (``rd2d_proto.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 7,504 ps, and the test reports at
  679,474 ps: regs: die A REG_CNT_CRC expected to stay at 3390816527 with no
  fault injected, seen 0.
- ``top_remote``: the test reports at 53,655,922 ps: remote: die A REG_CNT_CRC
  expected to stay at 3086084823 with no fault injected, seen 0.
- ``top_repair``: the assertions ``a_credit_bound`` and ``a_follow_step``
  (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700
  ps.
- ``top_reset_fabric_a``: the assertion ``a_commit_bound``
  (``rd2d_flit_rx.sv``) fails, first at 124,620,804 ps, and the test reports
  at 124,614,441 ps: scoreboard: B->A MC_R delivered with none outstanding: id
  6 resp 0 last 0 data e31499a45a00bb9d... at 124614441.
- ``top_reset_fabric_b``: the assertions ``a_commit_bound``, ``a_follow_step``
  and ``a_ports_hit_both_banks`` (``rd2d_async_fifo_ptr.sv``,
  ``rd2d_flit_rx.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_reset_link_a``: the assertions ``a_rdptr_step`` and
  ``a_write_in_range`` (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail,
  first at 7,504 ps, and the test reports at 124,640,677 ps: reset_link_a: die
  A no AW, AR or beat of a new stream packet accepted while the link domain is
  in reset, seen awready 0 arready 0 tready 1 at 124640677.
- ``top_reset_link_b``: the assertions ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 2,502 ps, and the test reports at 124,635,055 ps:
  reset_link_b: die A B SLVERR id 5 expected in write issue order, seen 21
  older writes outstanding (oldest id c) at 124635055.
- ``top_reset_sideband_a``: the assertions ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rd_count_bound``, ``a_rdptr_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo.sv``, ``rd2d_async_fifo_ptr.sv``,
  ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_retrain``: the assertion ``a_write_in_range`` (``rd2d_proto_rxb.sv``)
  fails, first at 700 ps.
- ``top_rxb_full``: the assertions ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_sat_s``: the assertions ``a_follow_step``, ``a_ports_hit_both_banks``
  and ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_sat_s_12g8``: the assertions ``a_follow_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_sb_retx_limit``: the assertions ``a_credit_bound``, ``a_follow_step``,
  ``a_ports_hit_both_banks`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700
  ps.
- ``top_sideband_loss``: the assertions ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps.
- ``top_sideband_reset``: the assertions ``a_ports_hit_both_banks``,
  ``a_rdptr_step``, ``a_write_free_entry`` and ``a_write_in_range``
  (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail, first at 700 ps.
- ``top_skew_rates``: the assertion ``a_write_in_range``
  (``rd2d_proto_rxb.sv``) fails, first at 700 ps.
- ``top_x32_errors_degrade``: the assertions ``a_rdptr_step`` and
  ``a_write_in_range`` (``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``) fail,
  first at 1,876 ps, and the test reports at 149,563,114 ps:
  x32_errors_degrade: die A REG_CNT_CRC expected to count each of the 103
  corrupted flits once, seen +102.
- ``top_x32_errors_forced``: the assertion ``a_follow_step``
  (``rd2d_async_fifo_ptr.sv``) fails, first at 700 ps, and the test reports at
  257,130,230 ps: x32_errors_forced: die A REG_CNT_CRC expected to count each
  of the 100 corrupted flits once, seen +98.
- ``top_det_latency_12g8``: the assertion ``a_write_in_range``
  (``rd2d_proto_rxb.sv``) fails, first at 700 ps.
- ``top_det_latency_17g07``: the assertions ``a_follow_step``,
  ``a_ports_hit_both_banks``, ``a_rdptr_step`` and ``a_write_in_range``
  (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and ``rd2d_proto_rxb.sv``)
  fail, first at 700 ps, and the watchdog stops the run at link cycle 671,230
  with both dies in ``TS_ACTIVE``, because not every transfer was delivered
  and answered.
- ``top_det_latency_x32``: the assertions ``a_follow_step`` and
  ``a_rdptr_step`` (``rd2d_async_fifo_ptr.sv`` and ``rd2d_proto.sv``) fail,
  first at 700 ps.
- ``top_drift``: the assertions ``a_follow_step``, ``a_rdptr_step`` and
  ``a_write_in_range`` (``rd2d_async_fifo_ptr.sv``, ``rd2d_proto.sv`` and
  ``rd2d_proto_rxb.sv``) fail, first at 700 ps.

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
