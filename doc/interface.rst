=======================
Raritan-D2D interface
=======================

Raritan-D2D is a die-to-die adapter. One instance sits in each die and drives
64 data lanes and 4 spare lanes per direction of a parallel chiplet PHY, plus
one track lane that carries a forwarded clock pattern. The adapter trains the
receive side of every lane, maps logical lanes onto good physical lanes, and
carries AXI4 and AXI4-Stream traffic to the partner die in 256-byte flits
protected by a CRC-32 and a go-back-N replay. A two-wire serial sideband runs
beside the main link and carries the training handshake and remote register
accesses. An APB4 register file sets the run-time modes and reports status.

This document specifies what is seen at the ports of ``rd2d_top`` and in its
registers. Types, widths and constants named here are those of ``rd2d_pkg``.
Where a figure is written as a constant name, the package value is the
reference.

Clocks and resets
=================

The adapter has three clock domains. They are asynchronous to each other,
except that ``i_ref_pulse`` is synchronous to the link clock.

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 52

   * - Domain
     - Clock
     - Reset
     - Contents
   * - link
     - ``i_link_clk``
     - ``i_link_rst_n``
     - PHY word clock: 133, 267, 400 or 533 MHz by rate. Training, deskew,
       lane map, flit send and receive, replay, multiframe counter, link
       halves of every asynchronous FIFO, event counters.
   * - fabric
     - ``i_fab_clk``
     - ``i_fab_rst_n``
     - 533 MHz. AXI4 and AXI4-Stream ports and the fabric halves of every
       asynchronous FIFO.
   * - sideband
     - ``i_sb_clk``
     - ``i_sb_rst_n``
     - 133 MHz. Sideband serial link and message engine, APB4 register file,
       interrupt.

Every reset is synchronous and active low, and must be held low for at least
16 cycles of its own clock and at least 16 sideband clocks. Its releasing
edge is the first edge of its clock at which it is sampled high. The three resets
may be asserted and released in any order and at any time. The two dies' link
clocks are frequency-locked with an unknown phase.

No port accepts a transfer while the logic behind it is in reset. While a
domain is in reset, every ready and valid output that it drives is low. While
the link domain is in reset, or the asynchronous FIFOs are being
re-initialized after a reset, the fabric ports accept no new request, no W
beat of a new write and no beat of a new stream packet. The link-reset
completions are made on the fabric side and go ahead meanwhile, so the W
beats of an open write and the rest of an open outbound stream packet are
still taken and dropped. After any domain reset no port
asserts a ready or valid output in its first cycle, and traffic resumes once
the reset handshake of the FIFOs has finished, 6 to 10 clocks later. Entries
that one side accepts in the 2 or 3 clocks before it sees the other side's
reset are lost with the rest of the link-layer state.

Reset of one domain alone
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reset
     - Outcome
   * - link domain
     - Training restarts from ``TS_RESET``. The link layer performs a link
       reset (see `Link reset`_): sequence numbers, replay buffer, contexts
       and credits are discarded. Both halves of every asynchronous FIFO are
       reset through a handshake with the fabric domain before either side
       accepts traffic again. The fabric ports stay out of reset and perform
       the link-reset completions of `Errors and resets`_. The training epoch
       is kept (see `Message codes`_). The partner die takes the new
       capabilities as a restart, sees them announce a fresh link layer and
       performs a link reset of its own. The event counters clear. Registers
       in the sideband domain keep their values, and the settings mirror
       resends them. The sideband keeps its session. The mirrored status
       reads zero until the first status mirror after the reset (see
       `Status`_).
   * - fabric domain
     - The agents attached to the local fabric ports are taken to be reset
       with it, so the local ports start empty and complete nothing that was
       outstanding. The link domain performs a link reset and resets both
       halves of every asynchronous FIFO through a handshake before traffic
       resumes. The partner die sees a link reset and performs the link-reset
       completions on its own ports. Training restarts with a fresh link
       layer, and the new capabilities make the partner train again too. An
       attempt that already announced a fresh link layer and has not reached
       its link reset carries on instead. The restart is not counted as a
       retrain. The transmit lanes send PRBS from the reset on, so the
       partner may count flits with a bad CRC until it leaves ``TS_ACTIVE``.
   * - sideband domain
     - The register file returns to its reset values and the sideband
       re-initializes with the partner (see `Sessions`_). The mirrored status
       reads zero until the first status mirror after the reset. An active
       link keeps the settings it captured at its last training and keeps its
       traffic.
       The shadowed settings that the next retrain captures are the reset
       values unless software writes them again. A remote access in progress
       is lost, and one that the partner has in progress to this die ends
       with ``ERROR`` at the partner. The interrupt output is low until a new
       cause is recorded.

Ports
=====

Every port below is sampled or driven at the rising edge of the clock of its
domain, except the sideband serial inputs, which are asynchronous.

Clocks, reset and reference
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 14 40

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - ``i_link_clk``
     - in
     - 1
     - link
     - link clock, the PHY word clock
   * - ``i_link_rst_n``
     - in
     - 1
     - link
     - link-domain reset, active low
   * - ``i_fab_clk``
     - in
     - 1
     - fabric
     - fabric clock
   * - ``i_fab_rst_n``
     - in
     - 1
     - fabric
     - fabric-domain reset, active low
   * - ``i_sb_clk``
     - in
     - 1
     - sideband
     - sideband clock
   * - ``i_sb_rst_n``
     - in
     - 1
     - sideband
     - sideband-domain reset, active low
   * - ``i_ref_pulse``
     - in
     - 1
     - link
     - common reference pulse, one cycle high, period a multiple of 256 link
       clocks

PHY
---

All PHY ports are in the link domain. During a link-domain reset
``o_phy_cal_req`` is low and the track lane keeps its pattern. The other PHY
outputs carry no defined value until training drives them.

.. list-table::
   :header-rows: 1
   :widths: 26 10 14 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_phy_tx_data``
     - out
     - 68 x 32
     - transmit word of each physical lane, bit 0 first in time
   * - ``o_phy_tx_track``
     - out
     - 32
     - track lane word, always ``32'h5555_5555``
   * - ``i_phy_rx_data``
     - in
     - 68 x 32
     - received word of each physical lane, bit 0 earliest
   * - ``i_phy_rx_track``
     - in
     - 32
     - track lane data samples
   * - ``i_phy_rx_track_edge``
     - in
     - 32
     - track lane edge samples
   * - ``o_phy_rx_dcode``
     - out
     - 68 x 6
     - receive delay code of each lane
   * - ``o_phy_rx_ccode``
     - out
     - 7
     - track lane clock code
   * - ``o_phy_rate``
     - out
     - 2
     - rate select (``rate_e``)
   * - ``o_phy_cal_req``
     - out
     - 1
     - calibrate request
   * - ``i_phy_cal_done``
     - in
     - 1
     - calibrate done
   * - ``i_phy_ready``
     - in
     - 1
     - PHY locked at the selected rate

Sideband serial
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_sb_tx_clk``
     - out
     - 1
     - forwarded sideband clock, registered in the sideband domain, low when
       idle and in reset
   * - ``o_sb_tx_data``
     - out
     - 1
     - sideband data, registered in the sideband domain, low in reset.
       Between frames it keeps the last bit of the frame.
   * - ``i_sb_rx_clk``
     - in
     - 1
     - partner's forwarded sideband clock, asynchronous
   * - ``i_sb_rx_data``
     - in
     - 1
     - partner's sideband data, asynchronous

APB4 and interrupt
------------------

All in the sideband domain. ``o_apb_pready`` is high whenever the sideband
domain is out of reset, so every access completes with zero wait states.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_apb_psel``
     - in
     - 1
     - select
   * - ``i_apb_penable``
     - in
     - 1
     - access phase
   * - ``i_apb_pwrite``
     - in
     - 1
     - write
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address
   * - ``i_apb_pwdata``
     - in
     - 32
     - write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``i_apb_pprot``
     - in
     - 3
     - protection type, ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - read data, valid in the access phase of a read
   * - ``o_apb_pready``
     - out
     - 1
     - ready, high out of reset
   * - ``o_apb_pslverr``
     - out
     - 1
     - error, valid in the access phase
   * - ``o_irq``
     - out
     - 1
     - interrupt, active high level

AXI4 ports
----------

Both AXI4 ports are in the fabric domain. The subordinate port takes requests
from the local fabric to the partner. Its signals are named ``i_s_axi_*`` for
inputs and ``o_s_axi_*`` for outputs. The manager port issues the partner's
requests to the local fabric, with signals named ``o_m_axi_*`` and
``i_m_axi_*``. Every valid and ready output is low during a fabric-domain
reset. AXI user signals are not carried.

.. list-table::
   :header-rows: 1
   :widths: 18 12 18 18 34

   * - Signal
     - Width
     - Subordinate port
     - Manager port
     - Notes
   * - ``awvalid``
     - 1
     - in
     - out
     -
   * - ``awready``
     - 1
     - out
     - in
     -
   * - ``awid``
     - 8
     - in
     - out
     - ``ID_W``
   * - ``awaddr``
     - 64
     - in
     - out
     - ``ADDR_W``
   * - ``awlen``
     - 8
     - in
     - out
     -
   * - ``awsize``
     - 3
     - in
     - out
     - at most 7 (128 bytes)
   * - ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``awqos``,
       ``awregion``
     - 2, 1, 4, 3, 4, 4
     - in
     - out
     - carried unchanged
   * - ``wvalid``
     - 1
     - in
     - out
     -
   * - ``wready``
     - 1
     - out
     - in
     -
   * - ``wdata``
     - 1024
     - in
     - out
     - ``DATA_W``
   * - ``wstrb``
     - 128
     - in
     - out
     -
   * - ``wlast``
     - 1
     - in
     - out
     -
   * - ``bvalid``
     - 1
     - out
     - in
     -
   * - ``bready``
     - 1
     - in
     - out
     -
   * - ``bid``
     - 8
     - out
     - in
     -
   * - ``bresp``
     - 2
     - out
     - in
     -
   * - ``arvalid``
     - 1
     - in
     - out
     -
   * - ``arready``
     - 1
     - out
     - in
     -
   * - ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``,
       ``arcache``, ``arprot``, ``arqos``, ``arregion``
     - as AW
     - in
     - out
     - carried unchanged
   * - ``rvalid``
     - 1
     - out
     - in
     -
   * - ``rready``
     - 1
     - in
     - out
     -
   * - ``rid``
     - 8
     - out
     - in
     -
   * - ``rdata``
     - 1024
     - out
     - in
     -
   * - ``rresp``
     - 2
     - out
     - in
     -
   * - ``rlast``
     - 1
     - out
     - in
     -

AXI4-Stream ports
-----------------

Both stream ports are in the fabric domain. The input takes beats from the
local fabric to the partner, and the output delivers the partner's beats.

.. list-table::
   :header-rows: 1
   :widths: 18 12 18 18 34

   * - Signal
     - Width
     - Input (``i_s_axis_*``)
     - Output (``o_m_axis_*``)
     - Notes
   * - ``tvalid``
     - 1
     - in
     - out
     -
   * - ``tready``
     - 1
     - out
     - in
     -
   * - ``tdata``
     - 1024
     - in
     - out
     - every byte valid, no TKEEP or TSTRB
   * - ``tlast``
     - 1
     - in
     - out
     -
   * - ``tdest``
     - 8
     - in
     - out
     - ``TDEST_W``
   * - ``tuser``
     - 32
     - in
     - out
     - ``TUSER_W``, one value per beat

PHY interface
=============

Transmit
--------

In every link clock the adapter drives one 32-bit word on each of the 68
physical lanes and one on the track lane, bit 0 first in time. The track lane
always carries the 1010 pattern (``32'h5555_5555``, bit 0 is 1). Each data
lane carries one of three sources, chosen per lane by the training state:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Lane content
   * - ``TXM_PRBS``
     - free-running PRBS-23 of the lane, ``b[n] = b[n-18] ^ b[n-23]``, started
       from ``LANE_SEED[l]`` at reset (bit ``i`` of the seed is ``b[i]``, the
       ``i``-th transmitted bit). ``LANE_HEAD[l]`` is driven during the reset
       and in the link clock after its releasing edge, and the sequence then
       runs on from its second word.
   * - ``TXM_DESKEW``
     - the first 1024 bits of the lane's sequence, restarting every 32 words.
       The transmit word counter counts words modulo 32 from the start of this
       pattern, and word 0 carries bits 0 to 31 of the sequence
       (``LANE_HEAD[l]``).
   * - ``TXM_FLIT``
     - flit data on the lanes of the transmit map. Failed and unused lanes
       keep sending their PRBS.

The seeds in ``rd2d_seed_pkg`` are chosen far apart on the sequence: no
lane's first 32 bits (``LANE_HEAD[l]``) occur anywhere within the first 1024
bits of another lane's sequence. A correlation match therefore identifies the
lane as well as its delay.

Receive
-------

Lane ``l``'s received stream is its partner's transmitted stream delayed by
``PHY_LAT_WORDS * 32 + S_l`` bits and cut into 32-bit words in the local link
clock, bit 0 earliest. ``S_l`` is the lane's skew, 0 to 287 bits (8 words
plus 31 bits). The behavioural PHY model uses ``PHY_LAT_WORDS = 2``. The
adapter makes no assumption about ``PHY_LAT_WORDS`` beyond what the deskew and
the MARKER measurement observe.

Delay codes
-----------

``o_phy_rx_dcode[l]`` is a circular phase of 64 steps per UI. A code driven in
link cycle ``t`` applies to the received word of cycle ``t + PHY_CODE_LAT``
(4) and later words. A change of more than one step, counted circularly,
between consecutive cycles corrupts the lane's word at the change. The adapter
never changes a code by more than one step per cycle.

Lane ``l`` has a zero-error window of ``w_l`` codes (14 to 40 in the model)
centred at ``c_l``: the codes ``c_l - floor(w_l/2)`` to
``c_l - floor(w_l/2) + w_l - 1``, taken modulo 64. Outside the window each bit
is wrong with probability 1/2. Jitter may move the effective code by one step
at random on any word, so the codes at the edges of the window flicker. Inside
the window bits are wrong only at the programmed bit error rate. Drift adds
the same signed offset, in steps, to every lane's centre and to the track
lane's phase.

Retiming and the code wrap
--------------------------

Each lane's sampler feeds a bit-level retiming stage that hands 32 bits per
link clock to the adapter. The retiming stage keeps the delivered stream in
place while the sampling point moves, so a code move of one step, in either
direction and across 63/0 included, neither drops nor repeats a bit.

The stage follows the lane's unwrapped code ``U_l``, which it compares with
the lane's unwrapped centre ``Cu_l`` (``c_l`` plus the accumulated drift, not
taken modulo 64). A one-step move, counted circularly, changes ``U_l`` by one,
so crossing 63 to 0 adds one and crossing 0 to 63 subtracts one. The stage
re-centres in three cases:

* at the first word after reset;
* on every lane when ``i_phy_cal_done`` rises;
* on a lane whose code moves by more than one step, which also corrupts the
  word on which the move applies (see `Delay codes`_).

Re-centring sets ``U_l`` to the value from ``Cu_l - 32`` to ``Cu_l + 31`` that
equals the code modulo 64, and records it as ``U0_l``.

From the word on which a code applies, lane ``l`` delivers in slot ``j`` the
transmitted bit ``j - (PHY_LAT_WORDS*32 + S_l) - k_l``, where
``k_l = floor((Cu_l - U_l + 31) / 64)``. Re-centring makes ``k_l`` zero, and
it stays zero while ``U_l`` stays from ``Cu_l - 32`` to ``Cu_l + 31``. A sweep
over a whole UI therefore moves a lane's stream by one bit, once, at the code
half a UI from the centre. The deskew, which runs after the sweep, sees the
stream as it stands then.

The retiming stage covers ``PHY_RETIME_UI`` (16) UI of code movement either
way from its last re-centring, that is ``|U_l - U0_l| <= 1024``. Beyond that
the lane's delivered data is undefined until the next re-centring, and the
PHY model reports an error.

The adapter therefore sees no change in a lane's alignment while the drift
tracker moves its code one step at a time, and the deskew needs no
compensation for drift. The block bounds the code movement instead. The drift
tracker counts its net moves from the start of clock calibration, which comes
after the calibrate handshake has re-centred every lane, and when the
magnitude reaches ``DRIFT_RETRAIN_STEPS`` (896, which is 14 UI) it requests a
retrain that keeps the link-layer state (see `Retrain`_), naming the drift
headroom cause. The request is held until clock calibration starts again, so
a count that reaches the threshold during training leads to a retrain once
the link is in ``TS_ACTIVE``. The sweep itself leaves each lane code 31 to 94
steps above where it started, so at most 990 steps of ``|U_l - U0_l|`` are
used when the request is raised, whatever the dwell, and the remaining 34
steps cover the moves made while the request waits.

Track lane
----------

The PHY samples the track lane at the clock code ``o_phy_rx_ccode`` (128 steps
over two UI, the same step size as the lane codes, applied after
``PHY_CODE_LAT``). It returns the data samples on ``i_phy_rx_track`` and the
edge samples on ``i_phy_rx_track_edge``. Edge sample ``k`` is taken 32 steps
(half a UI) after data sample ``k``, between data samples ``k`` and ``k+1``.

Calibration finds the code at which the data samples change (the data edge)
and sets the clock code 32 steps past it. A code whose data samples are not
all equal over its words is unclean, and the data edge is the middle of the
unclean codes between the two patterns, rounded up. Drift votes are taken wherever data
samples ``k`` and ``k+1`` differ. An edge sample ``k`` equal to data sample
``k`` means sampling is early, and the codes move up (later). An edge sample
equal to data sample ``k+1`` means sampling is late, and the codes move down.
Each word casts one vote, early or late by the majority of its transitions,
and none on a tie.

The tracker runs from the end of clock calibration until the next training
attempt starts. It adds the votes of each word to a signed count, and in
every second link clock the count also moves one towards zero. This leak
keeps the balanced votes at the lock point from adding up to a move, while a
drift of one step gives a steady majority that passes it. When the count
passes ``HYST`` (``count > HYST`` or ``count < -HYST``) the tracker clears it
and requests a move of one step. Votes are ignored while the move waits and
for 8 link clocks after it, so that the moved clock code reaches the samples
before they count again. A ``HYST`` below 4 acts as 4, because with a
smaller threshold the jitter of the track samples alone walks the codes
by up to three steps.

A move is made in the first link clock in which the die's own transmitter
may start a flit (every clock at x64, the clock of the first half at x32).
The clock code and all 68 lane codes change together at the end of that
clock, each by one step in the same direction. The retiming stage keeps the
received stream in place across a move, so the move may fall between the two
halves of a received x32 flit. During the eye sweep the lane codes take the moves that fall in a
dwell later, in the settle time before the next code is measured, so the
sweep measures every code relative to the tracked drift.

A move that falls in the dwell of the first code is handled differently. The
sweep discards that dwell and measures the first code again from the moved
codes, once per sweep. The first move after clock calibration most often
corrects the calibration by one step rather than following drift, and taking
it as drift would measure the first code twice and leave the code below it
unmeasured.

Rate and calibration
--------------------

``o_phy_rate`` selects the rate (``rate_e``: 4.27, 8.53, 12.8 or 17.07 GT/s,
giving link clocks of 133, 267, 400 or 533 MHz). ``i_phy_ready`` is high while
the PHY is locked at the selected rate and drops for a bounded time after the
rate changes (100 to 500 link cycles in the model).

``o_phy_cal_req`` and ``i_phy_cal_done`` form a four-phase handshake.
``i_phy_cal_done`` rises within 2,000 link cycles of the request rising (200
to 1,500 in the model) and falls after the request falls. The adapter raises
the request only while ``i_phy_cal_done`` is low, and holds it until done
rises.

Faults
------

A dead lane receives random bits at every code, so it fails the sweep.
Crossed lanes swap their received streams. They pass the sweep, because the
checker is self-synchronizing, and fail correlation, because each carries the
other lane's sequence.

Multiframe counter
------------------

Each die keeps an 8-bit multiframe counter (``MF_W``) in the link domain. It
counts link cycles, is set to 0 in the cycle after ``i_ref_pulse`` is high,
and wraps at 256. Because the pulse period is a multiple of 256 link cycles,
both dies' counters agree on the multiframe boundary up to the phase of the
link clocks.

After a link-domain reset the counter starts from 0 unaligned, and the first
pulse can move it. The same holds for the first pulse after the link clock
changes in ``TS_PHY_RATE``. Every later pulse arrives when the count is 255
and leaves it unchanged. The sequencer therefore holds back the deskew
pattern (the move from ``TS_EYE`` to ``TS_DESKEW``) until a pulse has been
seen since the link-domain reset and since the die last left
``TS_PHY_RATE``. This keeps the x32 word parity and the MARKER launch tied to
an aligned count, whatever the phase of the pulse. A die that sees no pulse
waits in ``TS_EYE`` until the step times out.

Training
========

Training starts by itself when the link domain leaves reset, as soon as a
settings mirror launched after the reset has arrived from the register file. Both directions
train at the same time, because each receiver needs only the partner's
transmitter to send the right pattern. The training state is reported in
``REG_STATUS.STATE`` with the ``train_state_e`` encoding, in which code 12
is not used.

Steps
-----

Each step ends at a barrier: the die sends the message in the third column
and waits for the event in the fourth. Messages are recorded when they
arrive, whatever the state, and consumed by the state that waits for them.

.. list-table::
   :header-rows: 1
   :widths: 16 34 24 26

   * - State
     - What happens
     - Die sends
     - Then waits for
   * - ``TS_RESET`` (0)
     - Idle after reset. Transmit lanes send PRBS.
     -
     -
   * - ``TS_SB_UP`` (1)
     - The sideband session is set up (see `Sessions`_).
     -
     - sideband up
   * - ``TS_CAPS`` (2)
     - Capabilities are exchanged.
     - ``SBM_CAPS``
     - partner ``SBM_CAPS``
   * - ``TS_PHY_RATE`` (3)
     - The rate is set to the lower of the two requested rates, the
       calibrate handshake runs and the PHY must be ready.
     - ``SBM_STEP`` 1
     - partner ``SBM_STEP`` 1
   * - ``TS_CLK_CAL`` (4)
     - The clock code is stepped over 128 codes, the data edge of the track
       pattern is found and the clock code is set 32 steps past it. The drift
       tracker runs from the end of this step onward.
     -
     - calibration done
   * - ``TS_EYE`` (5)
     - All 68 lane codes are swept together over 64 codes with a
       self-synchronizing PRBS-23 checker per lane. Each code is held for
       ``SETTLE`` words, then errors are counted over ``DWELL`` words. The
       widest zero-error run, joined across the wrap, is kept and the code is
       set to its centre. A lane whose widest window is narrower than
       ``MIN_EYE`` fails the sweep.
     - ``SBM_STEP`` 2 when the sweep is done, then ``SBM_STEP`` 3 with the
       deskew pattern on
     - partner ``SBM_STEP`` 2
   * - ``TS_DESKEW`` (6)
     - Each lane's arrival is found to the bit and word by correlation with
       its own first word. A lane with no match, or a different match on the
       verify period, fails correlation. Every lane is delayed to the latest
       lane plus one guard word.
     -
     - partner ``SBM_STEP`` 3, then deskew done
   * - ``TS_REPAIR`` (7)
     - The receive map is decided from the union of sweep and correlation
       failures (see `Lane mapping`_).
     - ``SBM_STEP`` 4 and ``SBM_MAP``
     -
   * - ``TS_AGREE`` (8)
     - On the partner's ``SBM_STEP`` 4 the transmitter returns to PRBS. On
       the partner's ``SBM_MAP`` a fresh link layer is held in link reset
       for 16 link clocks. Then the transmit map is applied, the credits are
       loaded, the transmitter switches to flits (IDLE) and the echo is
       sent.
     - ``SBM_MAP_ECHO``
     - partner ``SBM_STEP`` 4 and ``SBM_MAP``, and an echo equal to the own
       map
   * - ``TS_LL_INIT`` (10)
     - The receiver is enabled.
     -
     -
   * - ``TS_MARKER`` (9)
     - After the barrier a MARKER flit is launched and D is measured.
     - ``SBM_STEP`` 5
     - partner ``SBM_STEP`` 5, MARKER sent and MARKER received
   * - ``TS_ACTIVE`` (11)
     - DATA flits flow. After a retrain that kept state the link layer
       resumes.
     -
     -
   * - ``TS_FAILED`` (13)
     - Training has failed ``ATTEMPTS`` times in a row.
     -
     -

A die starts its flits before it sends its echo and enables its receiver
only on the partner's echo, so no receiver checks PRBS or takes a flit of a
link layer that is still to be reset.

Attempts and failure
--------------------

Every wait has a timeout of ``STEP_TIMEOUT`` x 64 link clocks, and a
``STEP_TIMEOUT`` of 0 turns the timeouts off. The timer restarts at each
state and phase from ``TS_PHY_RATE`` on. ``TS_SB_UP`` and ``TS_CAPS`` count as
one wait, whose timer starts with the attempt and keeps running when the die
goes back from ``TS_CAPS`` to ``TS_SB_UP``, so an attempt spends at most
64 x ``STEP_TIMEOUT`` + 1 link clocks in the two states together. A training
succeeds only when 64 x ``STEP_TIMEOUT`` link clocks cover the longest wait
of a step, such as the eye sweep of 64 x (``SETTLE`` + ``DWELL``) words or a
sideband exchange at the link's rate. Smaller values make attempts fail.

An attempt fails on a timeout, when clock calibration finds no edge, when no
clean half is left for the map, on an echo that differs from the map, on a
MARKER that does not arrive, and when the partner sends ``SBM_FAIL``. A die
whose own attempt fails sends ``SBM_FAIL`` with the reason, unless that
attempt was its last, in which case it sends only the final ``SBM_FAIL`` with
reason 0. A failed attempt starts the next one at ``TS_SB_UP``, which goes on
to ``TS_CAPS`` once the sideband is up. After ``ATTEMPTS`` failed attempts in
a row (0 counts as 1) the state is ``TS_FAILED``, ``REG_STATUS.FAILED`` is set
and the ``FAILED`` interrupt cause is recorded. Entering ``TS_FAILED``
performs the link-reset completions at the fabric ports and discards the
link-layer state. Only a software retrain request or a ``SBM_CAPS`` from the
partner starts training again, with a fresh link layer. A final ``SBM_FAIL``
sends a die in any state but ``TS_RESET`` and ``TS_FAILED`` to
``TS_FAILED`` at once, without an ``SBM_FAIL`` of its own. One that arrives
in ``TS_RESET`` is ignored, and the die trains as usual once its
settings have arrived.

While a die waits for the partner's capabilities it discards any
``SBM_FAIL``, ``SBM_STEP``, ``SBM_MAP`` or ``SBM_MAP_ECHO`` left from the
previous attempt. Capabilities with a new epoch that arrive in ``TS_SB_UP``
or ``TS_CAPS`` replace the ones received before, and the die sends its own
again. A sideband that goes down in ``TS_CAPS``, or a partner that starts a
new sideband session in either state, sends the die back to ``TS_SB_UP``.
Either way the attempt goes on and keeps its timer. From ``TS_PHY_RATE`` on,
every ``SBM_CAPS`` is taken as a restart of the partner, whatever its epoch,
because the partner sends none in an attempt once the die has left
``TS_CAPS``. A lost sideband or a new session restarts the attempt at
``TS_SB_UP``. Such a restart is counted as a failed attempt, and new
capabilities are used in the next one. A restart of the partner, once its
``SBM_CAPS`` has arrived, is not counted and never sends the die to
``TS_FAILED``, even on its last attempt, because the partner's restarts are
bounded by its own count or come from a reset of the partner. The die
restarts the attempt at ``TS_SB_UP`` with the timer of a new attempt, sends
no ``SBM_FAIL``, and keeps its count of failed attempts. Before that
``SBM_CAPS`` arrives, the die cannot tell a reset partner from a failing
one. An attempt that fails from a partner's reset in that time (a step that
reads the partner's lanes sees the reset PRBS, for example) is counted as
usual, and with no attempt left the die enters ``TS_FAILED`` until the
partner's ``SBM_CAPS`` starts training again.

With timeouts on, training therefore reaches ``TS_ACTIVE`` or ``TS_FAILED``
whatever the partner does, unless the partner is reset again and again. An
attempt has 20 waits: the capabilities exchange, four phases of
``TS_PHY_RATE``, one of ``TS_CLK_CAL``, two each of ``TS_EYE`` and
``TS_DESKEW``, three each of ``TS_REPAIR`` and ``TS_AGREE``, one of
``TS_LL_INIT`` and three of ``TS_MARKER``. Training ends within

    ``ATTEMPTS`` x 20 x (64 x ``STEP_TIMEOUT`` + 1) link clocks

of its start (see `Settings`_) or of the last restart of the partner, with
``ATTEMPTS`` of 0 taken as 1. With the reset values this is 7,864,380 link
clocks. A partner that restarts at every capabilities exchange holds each
attempt for one step timeout, so the die enters ``TS_FAILED`` after
``ATTEMPTS`` x (64 x ``STEP_TIMEOUT`` + 1) link clocks. With a partner that
sends each attempt's capabilities once, the exchange completes within a few
sideband round trips, far inside one step timeout, so it never makes an
attempt fail. After reset a die waits in ``TS_RESET`` until its settings have
arrived and starts training in the next clock.

Settings
--------

The settings are captured from the mirrored registers when training starts
after reset, at every retrain, when a fabric-domain reset restarts training
and when leaving ``TS_FAILED``, but not when an attempt restarts. After a
reset the sequencer waits in ``TS_RESET`` for a mirror launched after the
reset, so a link-domain reset alone keeps the settings that software wrote,
including those written while the link domain was in reset. The
requested rate and ``FORCE_X32`` go into the capabilities.
``REG_LINKUP_CYCLES`` holds the link clocks from the start of
training (the end of reset or the retrain request) to ``TS_ACTIVE`` of the
last completed training.

Retrain
-------

In ``TS_ACTIVE`` a retrain starts on any of these:

* a software request (``REG_CTRL.RETRAIN``), which is also how the rate is
  changed: software writes ``RATE`` and then requests a retrain;
* ``TIMER_RETRAIN`` replay timer expiries in a row without ack progress;
* net drift tracker moves since the eye sweep reaching ``DRIFT_RETRAIN_STEPS``
  (see `Retiming and the code wrap`_);
* ``SBM_RETRAIN`` from the partner.

For a local cause the die sends ``SBM_RETRAIN``, naming the cause, and both
dies go back to ``TS_CAPS``. A die that receives ``SBM_RETRAIN`` does not send
one back. A retrain request in any training state is ignored, so requests
made by both dies at once merge into one retrain. A software request made
while the sequencer still waits to hand an earlier message to the sideband is
held until ``SBM_RETRAIN`` can be sent. It is dropped if the die leaves
``TS_ACTIVE`` first, because the training then under way takes its place.

A die in ``TS_ACTIVE`` also trains again, as for a retrain, on ``SBM_CAPS``
from the partner, which has restarted after a reset, and on ``SBM_FAIL`` from
a partner whose attempt of the same training has failed. Neither message is a
retrain request, and the die does not send ``SBM_RETRAIN`` for it.

A retrain keeps the link-layer state unless either die's capabilities say
fresh: sequence numbers, replay buffer, R and S contexts, straddle positions,
credits and receive buffers are kept. Every step is trained again and D is
measured again. On resume the sender replays every unacknowledged flit and
the receiver clears its NAK-sent state. The fabric ports keep accepting
transfers into their queues, with backpressure when the queues fill, so no
transaction is lost.

A die's link layer is fresh when its state was discarded since it was last in
``TS_ACTIVE`` (by a link reset or by ``TS_FAILED``). A die that has taken
fresh capabilities from the partner announces fresh in every later attempt
until it reaches ``TS_ACTIVE``. When either die's ``SBM_CAPS`` says fresh,
both dies perform a link reset in ``TS_AGREE``.

Lane mapping
============

Each receiver decides the map for its own direction, and the partner's
transmitter applies it. The map is a ``lane_map_t``: a width and the failed
lanes.

With four or fewer failed lanes, the direction runs x64 and logical lane ``i``
goes to the ``i``-th good physical lane, counting from lane 0. Lanes therefore
shift up towards the spares 64 to 67. Good lanes beyond the 64th good lane
are unused.

With more than four failed lanes, the direction runs x32 on physical lanes 0
to 31 (``WIDTH_X32_LO``) if none of them failed, otherwise on lanes 32 to 63
(``WIDTH_X32_HI``) if none of those failed. If neither half is clean the
attempt fails. ``FORCE_X32`` set on either die makes both directions x32, with
the half chosen by the same rule. At x32 the ``failed`` field of the map is
0.

At x64, logical lane ``i`` carries flit bits ``[32*i +: 32]`` and one flit
moves per link clock. At x32 a flit goes as two halves on consecutive link
clocks, bits ``[1023:0]`` first, and logical lane ``i`` (0 to 31, on physical
lane ``base + i``) carries bits ``[32*i +: 32]`` of each half. The first half
is always sent in a cycle whose transmit word counter (modulo 32, counted
from the start of the deskew pattern) is even, so the receiver knows the word
parity from deskew. The receiver takes the word of even deskew phase as the
first half. Failed lanes and lanes outside the map keep sending PRBS. A new
map takes effect on the transmit lanes three link clocks after it is
applied. The switch to flits is immediate, so for two link clocks the lanes
of the previous map, and in the bonded build a module left without a stack,
can carry flit words.

Flits
=====

Layout
------

A flit is 256 bytes (``flit_t``). Byte ``k`` is bits ``[8*k +: 8]``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Part
     - Bits
     - Content
   * - header
     - 95:0
     - ``flit_hdr_t``, 12 bytes
   * - slot ``k`` (0 to 14)
     - ``96 + 128*k +: 128``
     - 16 bytes, contents set by tag ``k``
   * - CRC
     - 2047:2016
     - CRC-32 of bytes 0 to 251

The CRC is exactly zlib's ``crc32`` (IEEE 802.3 polynomial, reflected, initial
and final value ``0xFFFFFFFF``) over bytes 0 to 251, and its result is placed
in bytes 252 to 255 little-endian, so bits 2047:2016 hold the result as a
32-bit value.

Header
------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 1:0
     - ``flit_kind_e``: IDLE 0, DATA 1, REPLAY 2, MARKER 3
   * - ``seq``
     - 9:2
     - sequence number of a DATA or REPLAY flit, zero otherwise
   * - ``ack``
     - 17:10
     - last sequence number received in order (E - 1)
   * - ``nak``
     - 18
     - asks for replay from ``ack + 1``
   * - ``credit_ch``
     - 21:19
     - channel of the credit report (``chan_e``)
   * - ``credit_count``
     - 29:22
     - cumulative count of entries freed on that channel, modulo 256
   * - ``tags``
     - 89:30
     - tag of slot ``k`` at bits ``30 + 4*k +: 4`` (``slot_tag_e``)
   * - ``sstream``
     - 91:90
     - secure stream (1 to 3) whose stream slots the flit holds, 0 for none
       (see `Crypto build`_)
   * - ``kset0``
     - 92
     - key set of stream 0
   * - ``ksetn``
     - 93
     - key set of the stream named in ``sstream``
   * - ``eend``
     - 94
     - last flit of an epoch
   * - ``rsvd``
     - 95
     - zero

Bits 94:90 are zero in every flit of a build with ``CRYPTO`` of 0, and in
every flit of the crypto build while its crypto pipelines are bypassed.

Every flit, whatever its kind, carries the sender's current ``ack``, ``nak``
and credit report. The credit report rotates through AW, W, B, AR, R, S (the
``chan_e`` order), advancing by one channel for every flit sent and starting
at AW after a link reset.

Kinds
-----

* IDLE: sent whenever no DATA, REPLAY or MARKER flit is due. Every tag is
  EMPTY and every slot is zero. At x64 a flit is sent every link clock, so the
  receiver sees a continuous stream.
* DATA: a new flit with the next sequence number. It holds at least one
  non-EMPTY slot.
* REPLAY: a retransmitted DATA flit. Sequence number, tags and slots are
  bit-identical to the original. Header ``ack``, ``nak`` and the credit
  report are current, and the CRC is recomputed.
* MARKER: sent once per training in ``TS_MARKER``. Tags are EMPTY and slots
  are zero.

Before ``TS_ACTIVE`` a transmitter in flit mode sends IDLE flits, and a MARKER
on request.

Slot tags
---------

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Tag
     - Slot content
   * - 0
     - ``TAG_EMPTY``
     - zero
   * - 1
     - ``TAG_AW``
     - ``ax_slot_t``, one write request
   * - 2
     - ``TAG_AR``
     - ``ax_slot_t``, one read request
   * - 3
     - ``TAG_B``
     - ``b_slot_t``, 1 to 12 write responses
   * - 4
     - ``TAG_W_STRB``
     - the 128 strobes of the following W beat, strobe ``n`` at bit ``n``
   * - 5
     - ``TAG_W_DATA``
     - 128 bits of W data
   * - 6
     - ``TAG_W_DATA_LAST``
     - last data slot of a W beat with WLAST
   * - 7
     - ``TAG_R_HDR``
     - ``r_hdr_slot_t``, RID and RRESP for the following R beats
   * - 8
     - ``TAG_R_DATA``
     - 128 bits of R data
   * - 9
     - ``TAG_R_DATA_LAST``
     - last data slot of an R beat with RLAST
   * - 10
     - ``TAG_S_HDR``
     - ``s_hdr_slot_t``, TDEST and TUSER for the following stream beats
   * - 11
     - ``TAG_S_DATA``
     - 128 bits of stream data
   * - 12
     - ``TAG_S_DATA_LAST``
     - last data slot of a stream beat with TLAST
   * - 13
     - ``TAG_MAC``
     - ``mac_slot_t``, the MAC of one secure stream for one epoch (crypto
       build only)

Codes 14 and 15 are never sent, and code 13 only by the crypto build.

Slot formats
------------

Reserved bits are zero.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Slot type
     - Bits
     - Field
   * - ``ax_slot_t``
     - 63:0
     - address
   * -
     - 71:64
     - ID
   * -
     - 79:72
     - length (beats minus one)
   * -
     - 82:80
     - size
   * -
     - 84:83
     - burst
   * -
     - 85
     - lock
   * -
     - 89:86
     - cache
   * -
     - 92:90
     - prot
   * -
     - 96:93
     - QoS
   * -
     - 100:97
     - region
   * - ``b_slot_t``
     - 3:0
     - count of responses, 1 to 12
   * -
     - ``4 + 10*k +: 10``
     - response ``k`` (``b_rsp_t``: ID at 7:0, BRESP at 9:8), oldest at
       ``k = 0``, zero above the count
   * - ``r_hdr_slot_t``
     - 7:0, 9:8
     - RID, RRESP
   * - ``s_hdr_slot_t``
     - 7:0, 39:8
     - TDEST, TUSER
   * - data slot
     - 127:0
     - slot ``k`` (0 to 7) of a beat carries data bits ``[128*k +: 128]``

Messages
--------

A message occupies consecutive slots. When it does not fit in the rest of a
DATA flit it continues in slot 0 of the next DATA flit (the next sequence
number). This is called straddling. IDLE and MARKER flits between the two do
not interrupt it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Message
     - Slots
   * - AW, AR
     - one slot
   * - W beat
     - a ``W_STRB`` slot only when some strobe of the beat is clear, then 8
       data slots. The last is ``W_DATA_LAST`` when WLAST is set. A beat
       without a ``W_STRB`` slot has every strobe set.
   * - R beat
     - an ``R_HDR`` slot only when RID or RRESP differs from the R context,
       then 8 data slots. The last is ``R_DATA_LAST`` when RLAST is set. The
       header updates the context.
   * - stream beat
     - an ``S_HDR`` slot only when TDEST or TUSER differs from the S context,
       then 8 data slots. The last is ``S_DATA_LAST`` when TLAST is set. The
       header updates the context.
   * - B
     - one slot with 1 to 12 responses

The R context (RID and RRESP) and the S context (TDEST and TUSER) are
sequence state: the sender updates them as it packs, and they clear to zero
at a link reset. The first R beat after a link reset with RID 0 and RRESP
OKAY therefore carries no header.

At most ``MSG_PER_FLIT`` (2) messages of one channel start in one flit (a
beat counts as one message, and it starts at its first slot), and a flit holds
at most one B slot. These limits bound the receive-buffer write ports.

B responses accumulate. A B slot is packed when 12 responses are held, when
the oldest has been held for more than ``B_AGE`` link clocks (its age is 0 in
its first cycle held), or in the first slot of a flit that would otherwise be
EMPTY, including a flit that would otherwise not be sent. Responses are taken
into the accumulator only while the B credit covers all that are held, so a
B slot with ``n`` responses always has its ``n`` credits.

Send rate
---------

One flit is sent per link clock at x64 and one per two link clocks at x32
(``flit_en``). Every stage of the send pipeline advances only on ``flit_en``.

Link layer
==========

Arbitration and packing
-----------------------

The packer fills all 15 slots of a flit while messages wait, with no empty
slot between messages. A flit is filled in this order: the remainder of a
straddling beat, a B slot if one is due, up to two AW and up to two AR
requests, up to two beats, and a B slot in the first slot that would
otherwise be EMPTY. Two beats cannot both complete in one flit, so at most
one beat straddles into the next flit.

Beats are arbitrated between the AXI class (W and R) and the stream class by
deficit-weighted round robin counted in slots. Each class has a quantum of its
weight times 8 slots (``WEIGHT_AXI``, ``WEIGHT_STREAM``, a weight of 0 counts
as 1), and every slot of a packed flit is charged to its class. The turn
passes when the class holding it is idle or out of deficit and the other
class has a positive deficit. Debt is capped at 64 slots. With both classes
saturated, the share of slots taken by each class follows the ratio of the
weights (a stream share of 0.500 at 4:4 and about 0.745 at 2:6 were measured
at x64). Inside the AXI class W and R alternate. A channel is eligible only
while its available credit covers its next message, and when nothing is
eligible an IDLE flit is sent.

Sequence numbers and replay
---------------------------

Sequence numbers are 8 bits and the replay buffer holds 64 flits. After a link
reset the first DATA flit has sequence number 0, the receiver expects E = 0
and sends ``ack`` = 255.

The receiver expects sequence number E.

* A DATA or REPLAY flit with a good CRC and sequence number E is accepted, and
  E increments.
* One with a good CRC and a sequence number from E-64 to E-1 is a duplicate,
  dropped without a NAK.
* A flit with a bad CRC, or a DATA or REPLAY flit with a good CRC and any
  other sequence number, is dropped, and a NAK for E-1 is sent once. No
  further NAK is sent until E is accepted.
* A flit dropped because an earlier speculatively unpacked flit was dropped
  (see `Receive pipeline`_) causes no NAK.
* ``ack`` and ``nak`` are taken from every flit with a good CRC, in order or
  not, because they are cumulative.

The NAK is the ``nak`` bit in exactly one sent flit, whose ``ack`` is E-1.

The sender frees replay entries up to the received ``ack``. On a NAK it frees
up to the ``ack`` and replays from ``ack + 1``, restarting the replay if one
was in progress. A NAK received during a replay therefore restarts it from the
new point. Replayed flits go out as REPLAY before any new DATA flit. While 64
flits are unacknowledged no new DATA flit is sent.

An ack outside the sender's window is ignored. A NAK that finds nothing
outstanding, or arrives while the link is not in ``TS_ACTIVE``, starts no
replay. When an ack overtakes the replay in progress, the replay continues
from ``ack + 1`` and ends if nothing is left. An ack received in link cycle
``t`` frees entries at the end of cycle ``t + 1``, and a NAK received in cycle
``t`` starts its replay at the first ``flit_en`` from cycle ``t + 2``.

The replay timer runs in ``TS_ACTIVE`` while flits are unacknowledged. It is
reloaded on every ack progress, on every replay start and while nothing is
outstanding, and it expires ``REPLAY_TIMER`` link clocks after a reload. On
expiry the sender replays from the oldest unacknowledged flit. A
``REPLAY_TIMER`` of 0 disables the timer. After ``TIMER_RETRAIN`` expiries in
a row without ack progress the link layer requests a retrain, and a
``TIMER_RETRAIN`` of 0 disables that request. The count clears on ack
progress, on resume and at a link reset. Because a NAK is sent only once, the
timer is needed for progress when a replayed flit is lost. It must be longer
than a full-buffer replay plus the round trip (2 x 64 link clocks plus the
round trip at x32), because with a shorter timer and ``TIMER_RETRAIN`` on,
every resume meets ``TIMER_RETRAIN`` expiries before its first ack and the
link retrains without end.

``REG_CNT_REPLAY`` counts every replay started with at least one flit to
send, whether by NAK, timer or resume. ``REG_CNT_TIMER`` counts every
expiry. Nothing is accepted while a link reset is in progress.

A retrain keeps all of this state. On resume the sender replays everything
unacknowledged and the receiver clears its NAK-sent state.

Credits
-------

One credit is one receive-buffer entry: one request for AW and AR, one beat
for W, R and stream, and one response for B.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Channel
     - Initial credit
     - Receive buffer
   * - AW (``CH_AW``)
     - 32
     - write requests
   * - W (``CH_W``)
     - 128
     - write beats
   * - B (``CH_B``)
     - 64
     - write responses
   * - AR (``CH_AR``)
     - 32
     - read requests
   * - R (``CH_R``)
     - 128
     - read beats
   * - S (``CH_S``)
     - 128
     - stream beats

The initial credits are the partner's receive buffer depths, announced in the
capabilities in units of four entries and loaded when the transmitter
switches to flits after a link reset. The sender's available credit on a
channel is initial minus consumed plus returned. A credit is consumed once
when a message is packed and never again on replay. An entry is freed when
the port's output stage takes it from the buffer, at most two entries ahead
of the handshakes at the port. Each flit reports one
channel's cumulative freed count modulo 256, and the returned credit is the
increase since the last report for that channel, taken from every flit with a
good CRC whatever its kind, dropped or not. A report naming channel 6 or 7 is
ignored. All counts restart from zero at a link reset, and entries freed during a
link reset are not counted. Returned credit can be used by the packer two link
clocks after the flit carrying it is checked. Available credit never goes
below zero or above the initial value.

A credit is held from the pop of its entry to the use of the report that
counts it freed. In deterministic mode at x64, with the fabric always ready
and both clocks at 533 MHz, this credit loop lasts at most ``OFFSET`` + D +
25 link clocks, and one more for each metastable synchronizer sample.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Stage of an on-time flit
     - Link clocks, at most
   * - pop to commit
     - ``OFFSET`` + 5
   * - commit to the fabric read
     - 4
   * - fabric read to the freed count in the link domain
     - 3
   * - freed count to the header merge of the next flit that reports the
       channel
     - 6
   * - header merge to the first word on ``o_phy_tx_data``
     - 3
   * - first word to the use of the returned credit by the packer
     - D + 4

The W, R and S buffers hold 128 entries, so that at the reset ``OFFSET`` of
64 two of these channels sharing every flit's slots equally (15/16 of a beat
per link clock each) never wait for credit while D is at most 45 and the
port reads every entry within the 4 link clocks after its commit. Entries
that a stall of the port leaves unread stay in the buffer for as long as the
port reads exactly as fast as entries arrive, so each of them holds a credit
for that time, and the sender can then wait for credit while the port still
reads a beat every fabric clock. One
channel alone at 15/8 beats per link clock, or any channel at a larger
``OFFSET``, runs at 128 beats per credit loop.

Receive pipeline
----------------

The receiver checks the CRC in a pipeline while it unpacks the slots of each
flit into the receive buffers speculatively. It takes a flit only while
training has enabled it and no link reset is in progress. A flit is
committed, and its entries become visible to the fabric side, only when its
CRC is good and it is accepted. The check result is ready two link clocks
after the flit arrives, and the commit is visible three link clocks after
arrival. The receiver keeps a committed and a speculative copy of the R and S
contexts and of every straddle position, including a partial beat's data.

* A flit is unpacked speculatively only if its header says DATA or REPLAY and
  its sequence number is the one the receiver predicts: E plus the number of
  flits ahead of it in the pipeline that were unpacked and are not yet
  resolved.
* Dropping a flit that was not unpacked (a duplicate, an IDLE or MARKER flit,
  an unexpected sequence number) leaves the speculative copies unchanged.
* Dropping a flit that was unpacked reloads the speculative copies from the
  committed copy, and every flit behind it in the pipeline is dropped too,
  with no NAK (a bad CRC still counts in ``REG_CNT_CRC``), whatever its kind and whether or not it was unpacked. A flit
  that was not unpacked must go as well, because its prediction counted the
  dropped flit: a REPLAY of E arriving just as a corrupted flit read as E is
  dropped would otherwise be accepted with nothing written. A flit dropped
  this way loses its unpacked mark, so it does not reload the speculative
  copies a second time.
* Every speculative write is gated by the real free space of its buffer: an
  entry is written only if the write position minus the read position
  synchronized from the fabric side, modulo 256, is below the depth. A gated
  write is dropped, so a dropped flit never overwrites an unread entry. An
  accepted flit always holds credit for its entries and never meets the gate.

Link reset
----------

A link reset discards the link-layer state of both dies: sequence numbers,
replay buffer, send queues, contexts, straddle positions, credits and
receive buffers. It happens on a link-domain reset or a fabric-domain reset of
either die, and when the partner's capabilities announce a fresh link layer
while this die holds state. The fabric ports then perform the completions
listed under `Errors and resets`_.

Protocol tunnels
================

Subordinate port
----------------

The subordinate port accepts up to 64 outstanding writes and 64 outstanding
reads. A write is outstanding from its AW handshake to its B handshake, and a
read from its AR handshake to the handshake of its last R beat. A 65th
request of a class waits with ready low until one completes. A W beat is
accepted only after the AW of its write has been accepted. Requests and W
beats are sent to the partner in the order accepted, each channel in order.
Each send queue holds 16 entries and takes one entry per fabric clock.

Responses return in the order the partner's fabric gives them, which keeps the
AXI per-ID order. There is no reorder buffer. Reads and writes are
independent, and their mutual order is free.

Manager port
------------

The manager port issues the partner's requests in the order they were
accepted at the partner's subordinate port, each channel in order. The W
beats of a write are presented only after that write's AW handshake on this
port, and at most 15 write bursts are open at a time. WLAST is set from the
beat count of the burst. Responses from the local fabric are returned in the
order received.

Stream
------

Stream beats are delivered at the partner's stream output in exactly the
order accepted at the stream input, with TDATA, TLAST, TDEST and TUSER
unchanged, so order per TDEST is kept. Packets are not reassembled and beats
of different TDEST may interleave as they did at the input.

End-to-end order
----------------

Every transaction is delivered once. Order per AXI ID and per TDEST is kept
end to end, across replay and retrain.

Latency modes
=============

MARKER and D
------------

Every training, the first one and every retrain alike, measures D again at
the width and lane map it has just agreed. In ``TS_MARKER`` the transmitter
launches one MARKER flit so that its first word (at x32 its first half) is
driven on ``o_phy_tx_data`` in a cycle where the sender's multiframe counter
is 0. That cycle is the MARKER's launch boundary. A MARKER never replaces a
DATA or REPLAY flit, and waits for the next multiframe instead.

At x32 a flit starts only on an even transmit word count. The sequencer starts
the deskew pattern in a cycle where the multiframe counter is even, so the
word count and the counter keep the same parity and the MARKER can start at
count 0.

The receiver records D, its own multiframe counter value in the cycle the
MARKER arrives at the receive check pipeline. Because both counters are
aligned, D is the transit time in link clocks from the launch boundary of a
flit to its arrival, and it is the same for every flit of that training. D is
exact only while this transit is below 256 link clocks. D is reported in
``REG_LATENCY``.

The launch boundary of any flit is the link cycle in which its first word is
driven on ``o_phy_tx_data``. Its arrival at the receive check pipeline is D
link clocks later.

Low-latency mode
----------------

With ``LAT_DET`` clear, a flit is committed as soon as it checks: its entries
become visible to the fabric crossing 3 link clocks after its arrival, which
is D + 3 link clocks after its launch boundary. At x64, zero skew and a
533 MHz fabric clock, the adapter latency from a sending fabric port to the
receiving fabric port is at most 16 link clocks, excluding the PHY.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage
     - Latency
   * - fabric handshake to the link edge that ends the first cycle in which
       the packer can pop the entry
     - above 2 and at most 3 link clocks over every phase of the two clocks
   * - from that edge to the edge that ends the cycle in which the first
       word is driven on ``o_phy_tx_data``
     - 5 link clocks
   * - arrival of a flit at the receive check pipeline to its commit
     - 3 link clocks
   * - commit in the link domain to the first fabric edge at which the
       fabric can take the entry
     - 1 link clock plus 2 + p fabric clocks (see below)
   * - fabric read of a receive entry to its credit count in the link domain
     - 2 to 3 link clocks

The commit pointer is published to the fabric clock at the link edge that
ends the commit cycle, and the fabric can take the entry at the third fabric
edge after that link edge. ``p`` is the time from the link edge to the next
fabric edge in fabric clocks, with 0 < p <= 1, and a fabric edge that
coincides with the link edge does not sample the new pointer. The crossing is
therefore above 2 and at most 3 fabric clocks after that link edge at every
rate. With clocks of fixed frequency and phase, ``p`` follows the repeating
phase pattern of the two clocks, so the crossing of each flit can be
predicted exactly. The published pointer advances by one entry per link
clock, so the second entry of one channel committed in the same cycle is
published a link clock after the first.

A metastable synchronizer sample can add one clock of the destination domain
to each crossing.

A link stack whose flit enable is asserted only in every ``k``-th link clock
has a longer path and a higher bound. This is the case at x32 (``k`` = 2,
see `Send rate`_) and for a stack that shares its module in the bonded build
(``k`` = 2 at x64 and 4 at x32, see `Placement of the stacks`_). With one
stack per module, each stack of the bonded build has the figures of its
module's width. The crossing into the link domain, the receive check
pipeline, the release and the crossing to the fabric do not wait for the flit
enable and keep the figures of the table above. Three stages change.

* The packer pops only in a clock of its stack's flit enable, so the pop
  comes 0 to ``k`` - 1 link clocks after the first link clock at which the
  entry could be popped. A fabric handshake has no fixed phase to the flit
  enable, so every wait in that range occurs.
* The packer's flit register, the replay unit's flit register and the two
  CRC stages each load once per flit enable, the first in the clock of the
  pop, so the finished flit is presented to the lane map from the clock after
  the stack's third flit enable after the pop. The lane map takes a whole
  flit in the clock of the fourth, 4 x ``k`` link clocks after the pop, and
  drives its word a link clock later (4 x ``k`` + 1). It takes the first
  half of an x32 flit one link clock earlier and drives it in the clock of
  that enable (4 x ``k``).
* An x32 flit reaches the receive check pipeline with its second half, one
  link clock later than an x64 flit whose first word is driven in the same
  clock. On a shared module the crossbar passes each stack's flit straight
  from the lane map's registers, so a stack's flit arrives as it would on a
  module of its own.

The bound of each case is the x64 bound plus the link clocks that these
stages add in the worst slot phase.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Stage, in link clocks
     - x64
     - x32
     - shared module, x64
     - shared module, x32
   * - flit enables of the stack, one in every ``k``
     - 1
     - 2
     - 2
     - 4
   * - wait from the first link clock at which the packer can pop the entry
       to the pop
     - 0
     - 0 or 1
     - 0 or 1
     - 0 to 3
   * - pop to the first word (x32: first half) on ``o_phy_tx_data``
     - 5
     - 8
     - 9
     - 16
   * - arrival at the receive check pipeline, beyond that of an x64 flit
       driven in the same clock
     - 0
     - 1
     - 0
     - 1
   * - added to the x64 latency, over the slot phase
     - 0
     - 4 to 5
     - 4 to 5
     - 12 to 15
   * - adapter latency, at most
     - 16
     - 21
     - 21
     - 31

Deterministic mode
------------------

With ``LAT_DET`` set, the receiver holds each accepted flit in a release queue
until its commit cycle. A flit is accepted when it checks with a good CRC, is
of kind DATA or REPLAY and carries the expected sequence number. IDLE and
MARKER flits and dropped flits are never committed and never counted.

For an accepted flit with launch boundary ``L`` and arrival ``A = L + D``, the
commit cycle ``C`` is the first link cycle in which its receive-buffer entries
are visible to the fabric crossing. ``Cp`` is the commit cycle of the flit
accepted before it. The AW, AR and B crossings publish their write pointer
one entry per link clock, so a second entry of one flit becomes visible a
link clock later. Entry ``k`` of a flit's AW, AR or B group (counted in slot
order, and within the B slot from the oldest response) is visible at
``C + k``.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Accepted flit
     - Commit cycle
     - Late
   * - DATA, with ``OFFSET`` at least D + 3
     - ``C = L + OFFSET``, which is ``A + OFFSET - D``
     - no
   * - REPLAY
     - ``C = max(A + 3, Cp + 1)``
     - yes
   * - DATA, with ``OFFSET`` below D + 3
     - ``C = max(A + 3, Cp + 1)``
     - yes

Commits are made in sequence order, one flit per link clock at most, and a
late flit never passes a flit accepted before it. With an on-time flit ahead
of it, a late flit is committed in the link clock after that flit. Every late
flit adds one to ``REG_CNT_LATE``. Low-latency mode never counts late flits.
In the bonded build the merge can also hold an entry of an on-time flit
behind the other stack, and `Merge holds`_ counts every such entry.

The release queue holds 256 flits. Per flit it keeps only the commit cycle and
the end write position of each receive buffer, not the flit data. ``OFFSET``
ranges from 0 to 255, and at one flit per link clock no more than
``OFFSET - D - 2`` flits wait at once, so the queue never fills. Note that a
flit waiting in the queue still holds its credits, so ``OFFSET`` lengthens
the credit loop (see `Credits`_).

``REG_STATUS.OFFSET_SMALL`` is cleared when a training begins and is decided
when the MARKER is received. It is set if ``LAT_DET`` is set and ``OFFSET`` is
below D + 3, and the ``OFFSET_SMALL`` interrupt cause is then recorded, once
per training. The link still goes to ``TS_ACTIVE``, and every DATA flit of
that training is late.

``LAT_DET`` and ``OFFSET`` are shadowed settings and change only at a retrain.
A flit accepted before the retrain keeps the commit cycle given by the
settings and D in force when it was accepted. Because a training lasts far
longer than 256 link clocks, the queue is empty before the first flit of the
next training arrives. A link reset discards every flit held in the queue
without committing it, together with the receive buffers.

End to end
----------

In deterministic mode the block holds the time from a flit's launch boundary
to its commit at exactly ``OFFSET`` link clocks for every on-time flit,
whatever the skew, lane repair, width, rate or retrain. The rest of the path
is held constant only under these conditions:

* The receive crossing to the fabric clock adds 1 link clock plus 2 + p
  fabric clocks, with 0 < p <= 1 set by the phase of the fabric clock to the
  link clock (see `Low-latency mode`_). With link and fabric clocks of fixed
  frequency and phase this is a constant number of fabric clocks for flits
  committed in the same phase.
* The send side, from the fabric handshake to the launch boundary, is
  constant only for a transfer that finds its send queue empty, credit
  available and no flit waiting ahead of it, and at x32 only for transfers
  handshaken in the same phase of the two-clock flit period.

The block cannot hold constant:

* one clock of the destination domain added by a metastable synchronizer
  sample at either crossing, so fabric-to-fabric latency of non-replayed
  flits can vary by one fabric clock at each crossing;
* a change in the phase between link and fabric clocks, such as a new link
  clock after a rate change, which changes the crossing figures in fabric
  clocks;
* waits on the send side for arbitration, credits and replay;
* replayed and late flits, which commit as given above;
* in the bonded build, entries that the merge holds behind the other stack,
  which `Merge holds`_ counts.

Sideband
========

Wire
----

The sideband sends a forwarded clock ``o_sb_tx_clk`` and data
``o_sb_tx_data`` at a quarter of ``i_sb_clk`` (33.3 Mb/s at 133 MHz). A bit
time is four sideband clocks: the clock is low for two, with the data
changing at its falling edge, and high for two. The clock idles low and
toggles only during a frame, and data is taken at its rising edge. A frame is
64 bits, bit 0 first. At least 8 idle bit times (32 sideband clocks, clock
low) separate two frames.

The receiver oversamples both wires with ``i_sb_clk`` after a two-stage
synchronizer and takes a bit at each rising edge of the received clock. It
discards a partial frame after 4 bit times (16 sideband clocks) without a
rising edge. The sender cuts a frame short only to void a request (see
`Sessions`_). Its clock then stops low, and the idle gap follows.

Frame
-----

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Field
     - Bits
     - Meaning
   * - ``ack``
     - 0
     - 0 for a request, 1 for a reply
   * - ``seq``
     - 1
     - alternating bit of a request. A reply carries the bit of the request
       it answers.
   * - ``code``
     - 7:2
     - message code (``SBM_*``)
   * - ``payload``
     - 55:8
     - payload, bit 0 at frame bit 8
   * - ``crc``
     - 63:56
     - CRC-8 of bits 55:0, its bit 0 at frame bit 56

The CRC-8 has polynomial 0x07 and initial value 0, without reflection or final
XOR. It is computed over frame bits 0 to 55 in that order: for each bit ``d``,
``f = crc[7] ^ d`` and ``crc = {crc[6:0], 1'b0} ^ (f ? 8'h07 : 8'h00)``. A
frame whose CRC does not match is discarded.

Requests and replies
--------------------

Each die has at most one request outstanding. The receiver sends exactly one
reply frame for every request it takes, and a reply goes out ahead of any
request waiting for the wire.

* A request is retransmitted unchanged, with the same ``seq``, when no
  matching reply has arrived after ``REG_CFG_SB.TIMEOUT`` sideband clocks of
  idle transmit wire. The count starts at the end of the idle gap (8 bit times) that
  follows the request's last transmission, and it pauses while the die sends
  a reply and its gap. Each retransmission counts in ``REG_CNT_SB_RETX``. A
  request is never abandoned within a session, except that a link-domain
  reset voids a request from the link side (see `Sessions`_).
* A reply matches when ``ack`` is 1, ``seq`` equals that of the outstanding
  request, and its code is the expected one: the request code itself for
  training messages (payload 0), ``SBM_REG_RDATA`` for ``SBM_REG_READ``,
  ``SBM_REG_WACK`` for ``SBM_REG_WRITE``, ``SBM_SESSION_INFO`` for
  ``SBM_SESSION_QUERY``, and ``SBM_HELLO`` with the same session for
  ``SBM_HELLO``. Any other reply is discarded. On a match the sender toggles
  its ``seq``, except after a query or a hello.
* A request whose ``seq`` equals the receiver's expected bit is new. It is
  taken only if its consumer can take it (the link-side mailbox is empty, or
  the register file is idle for a register access). Otherwise it is dropped
  unanswered and the sender retransmits it. A taken request is answered, the
  reply is stored and the expected bit toggles.
* A request with the other bit is a duplicate. It is answered again with the
  stored reply, or ignored when no reply is stored or a register answer is
  still pending. It is never acted on a second time.
* Requests other than ``SBM_SESSION_QUERY`` and ``SBM_HELLO`` are ignored
  while the receiver holds no session of the partner.
* ``SBM_VOID`` is taken by the sideband itself and never passed to the link
  side, so it is always taken when new. It is answered with ``SBM_VOID`` and
  payload 0. A reply to it matches when ``seq`` is that of the void and the
  code is ``SBM_VOID`` or the code of the request that the void replaced,
  because the partner answers a void that repeats a request it has taken
  with the stored reply of that request.

Sessions
--------

Each die keeps the session number it announced and the partner's last
announced session with a valid bit. Both reset with the sideband domain, to 0
and invalid.

After its sideband reset a die sends ``SBM_SESSION_QUERY``, repeated on
timeout. The partner answers ``SBM_SESSION_INFO`` with the session it holds
from this die (0 when it holds none) and a valid bit. Query and info skip the
sequence bit and the stored reply. The die then sends ``SBM_HELLO`` with the
info value plus one, modulo 256, repeated on timeout with the same number, and
with ``need`` set while the die holds no valid session of the partner. The
partner answers ``SBM_HELLO`` with the same number.

A hello whose session differs from the one held, or that arrives while none is
held, starts a new session at the receiver. The receiver records the number,
resets its expected bit to 0, clears its stored reply, abandons a pending
register answer and drops any request the link side has not yet taken. The
link side learns of the new partner session before any message of it, and
never in the same link clock as a message. If the
hello has ``need`` set and the receiver's own session is up, the receiver
announces itself again (query, then hello), because the partner's receive
state is gone. Its outstanding request is then dropped, a local remote access
in progress ends with ``ERROR``, and its ``seq`` restarts at 0. A hello with
the session already held is only answered again.

The sideband is up when the die's hello has been answered and it holds a
valid session of the partner. Messages from the link side are dropped while
it is down.

A sideband reset alone leaves an active link in ``TS_ACTIVE``. If the partner
is training, it restarts its attempt at ``TS_SB_UP``. A link-domain reset
alone leaves the session, ``o_sb_up`` and the retransmission count as they
are. The link-side mailboxes restart, so a message from the partner that one
of them holds can be lost, and the link side sees the sideband down in its
first 2 link clocks.

Nothing that the link side handed to the sideband before a link-domain reset
goes to the partner once the sideband domain sees the void request. The link
domain raises a void request from its reset on and holds it until the
sideband domain has answered, and it hands the sideband no message until that
answer has been withdrawn. While the sideband domain sees the request, it:

* drops a message from the link side that is not yet the outstanding
  request, including one still crossing from the link domain;
* drops an outstanding request from the link side whose first frame has not
  started;
* replaces an outstanding request from the link side whose first frame has
  started, cut short or not, with ``SBM_VOID`` and the same ``seq``. The void
  goes out as soon as the wire is free, without counting as a
  retransmission, and is then retransmitted as any request until its reply
  arrives (see `Requests and replies`_);
* cuts short a frame of a request from the link side that is on the wire,
  so the partner discards it.

The sideband domain sees the void request at most 4 sideband clocks after the
first link clock edge at which the reset is sampled low. A frame whose last
rising clock edge went out before then is complete, and the partner can take
it. When the sideband is up at the release of the reset, the first link clock
edge at which the link side can hand over a message comes more than 4 link
clocks plus 1 sideband clock after the releasing edge, and at most 6 link
clocks plus 3 sideband clocks after it. The next message from the link side
waits while a void is outstanding.

Message codes
-------------

Payload bit positions are within the 48-bit payload. Unlisted bits are zero.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Code
     - Value
     - Payload
   * - ``SBM_SESSION_QUERY``
     - 0x01
     - none
   * - ``SBM_SESSION_INFO``
     - 0x02
     - [7:0] session held from the asking die, [8] valid
   * - ``SBM_HELLO``
     - 0x03
     - [7:0] session, [8] need
   * - ``SBM_VOID``
     - 0x04
     - none. Replaces a request from the link side that a link-domain reset
       abandoned (see `Sessions`_).
   * - ``SBM_CAPS``
     - 0x10
     - [1:0] requested rate, [2] ``FORCE_X32``, [3] fresh, [6:4] own attempt
       epoch, [9:7] the partner's latest epoch received, [10] that epoch is
       valid, [46:11] own receive buffer depths in units of four entries,
       minus one, 6 bits each, channel ``k`` at ``11 + 6*k +: 6`` in the
       order AW, W, B, AR, R, S
   * - ``SBM_STEP``
     - 0x11
     - [2:0] step number, 1 to 5, [47:45] sender's epoch
   * - ``SBM_MAP``
     - 0x12
     - [1:0] width (``width_e``), [4:2] failed lane count 0 to 4, then the
       failed physical lane indices in ascending order at [11:5], [18:12],
       [25:19] and [32:26] (unused ones 0), [47:45] sender's epoch. At x32
       the count is 0.
   * - ``SBM_MAP_ECHO``
     - 0x13
     - bits [44:0] of the ``SBM_MAP`` it answers, [47:45] sender's epoch
   * - ``SBM_RETRAIN``
     - 0x14
     - cause, one bit per cause, several may be set: [0] software, [1]
       software with a new ``RATE`` (set with [0]), [2] replay timer, [3]
       drift headroom
   * - ``SBM_FAIL``
     - 0x15
     - [2:0] reason: 1 timeout, 2 clock calibration, 3 lane map, 4 echo
       mismatch, 0 in a final message, [3] final (the sender entered
       ``TS_FAILED``), [47:45] sender's epoch
   * - ``SBM_REG_READ``
     - 0x20
     - [11:0] register address
   * - ``SBM_REG_WRITE``
     - 0x21
     - [11:0] register address, [43:12] write data
   * - ``SBM_REG_RDATA``
     - 0x22
     - [31:0] read data
   * - ``SBM_REG_WACK``
     - 0x23
     - none

A training message is acknowledged by a reply with the same code and payload
0. A second copy of a training message within one attempt is ignored.

Every attempt has a 3-bit epoch, counted up when the attempt sends its first
``SBM_CAPS``. The epoch is reset with the sideband domain and kept over a
link-domain reset, so the attempt after a link-domain reset never has the
epoch of the one it abandoned, whose messages the partner may have taken
before the reset. A new session of the partner voids the epoch held from it. A die
goes past ``TS_CAPS`` only when it holds a partner ``SBM_CAPS`` that reports
the die's own current epoch as received, so each die sends ``SBM_CAPS``
again when a new partner epoch arrives.
``SBM_STEP``, ``SBM_MAP``, ``SBM_MAP_ECHO`` and a non-final ``SBM_FAIL`` are
taken only when their epoch equals the partner's latest ``SBM_CAPS`` epoch,
and are dropped otherwise, so a message from an abandoned attempt never
moves a new one. The receive credits loaded at link-layer init are four
times the partner's depth field plus four, held at 255 if larger.

Remote register access
----------------------

A remote access is started through the remote-access window (see
`Registers`_). The sideband sends ``SBM_REG_READ`` or ``SBM_REG_WRITE``, and
the partner performs the access on its own register file and answers with
``SBM_REG_RDATA`` or ``SBM_REG_WACK``. The access ends with ``DONE`` when the
answer arrives. It ends with ``ERROR`` at once when it is started while the
sideband is down, and when the sideband goes down or the partner's session
restarts while it is in progress.

An access that has no answer 16 x ``REG_CFG_SB.TIMEOUT`` sideband clocks after
it started ends with ``TIMEOUT``, so a partner that stops answering does not
hold the window busy. The request itself is not abandoned. It is retransmitted
until its answer arrives, and that answer is then discarded. An access started
meanwhile stays busy and is sent after that answer.

At the partner a remote access behaves as an APB access with these
differences. A read of an unmapped address returns 0. A write to an unmapped
address or a read-only register has no effect. The remote-access window
(``REG_RMT_ADDR`` to ``REG_RMT_RDATA``) cannot be reached remotely: a remote
read of it returns 0 and a remote write has no effect. A remote write to
``REG_CTRL`` acts as a local one.

Errors and resets
=================

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Outcome
   * - flit with a bad CRC, lost flit
     - Dropped and replayed under the rules of `Sequence numbers and
       replay`_. Each flit with a bad CRC counts once in ``REG_CNT_CRC`` and
       records the ``CRC_ERR`` interrupt cause. Each replay counts once in
       ``REG_CNT_REPLAY``. Nothing is lost, duplicated or reordered.
   * - sideband frame with a bad CRC, lost frame
     - Discarded. The sender retransmits on timeout. Duplicates are
       recognized by the sequence bit.
   * - lane fails training
     - Repaired onto a spare, or the direction runs x32, or the attempt
       fails.
   * - replay timer expires repeatedly
     - Retrain after ``TIMER_RETRAIN`` expiries in a row, counted in
       ``REG_CNT_TIMER``.
   * - link reset
     - See below. Then training runs with a fresh link layer.
   * - training fails ``ATTEMPTS`` times
     - ``TS_FAILED``. The link-reset completions below are performed. After
       them the subordinate port answers every new request with SLVERR: a
       read with ``ARLEN + 1`` beats of RDATA zero, RLAST on the last, and a
       write after taking its W beats. Every beat at the stream input is
       accepted and dropped, and each packet counts once in ``REG_CNT_DROP``
       when its TLAST beat is taken.
   * - sideband-only reset
     - See `Reset of one domain alone`_.

Link-reset completions
----------------------

After a link reset, and on entering ``TS_FAILED``, the fabric ports of a die
whose fabric domain is not in reset complete what they hold as follows. Both
are called a link loss below.

Subordinate port. Every outstanding write and read is completed with SLVERR.
Reads and writes are completed independently, each class in its own issue
order, so per-ID order is kept and no read response waits for W data or a
write response.

* A read returns only its beats not yet delivered, each with RRESP SLVERR and
  RDATA zero, with RLAST on the last.
* A write takes the W beats still owed for it, drops them, and then answers
  BRESP SLVERR.
* The completions are given before any response to a newer request with the
  same ID. After a link loss the port takes no new AW until every write of
  its table is complete and the link is up again, and the same holds for AR
  and reads.
* Responses that reached the receive buffer but were not yet delivered are
  discarded, and their transactions end with SLVERR.
* A transaction completed this way may or may not have been performed in part
  or in whole at the partner.

Manager port.

* A write whose AW handshake has happened, or whose AW is being presented, is
  completed: the port finishes the AW handshake if needed and presents the
  remaining W beats of the burst with WSTRB zero and WDATA zero, WLAST on the
  last, before any W beat of a newer write.
* A read whose AR is being presented finishes its handshake.
* Responses from the fabric to requests issued before the link loss are
  accepted and dropped. New AW and AR requests wait until all of them have
  been received.

Stream ports.

* At the stream input, a packet that was open (some beats accepted, TLAST not
  yet accepted) is dropped up to and including its TLAST beat. It counts once
  in ``REG_CNT_DROP`` when its TLAST beat is taken.
* From a link loss until the link is active again, the stream input accepts
  no first beat of a new packet, other than those accepted and dropped in
  ``TS_FAILED``.
* At the stream output, a packet that was open (some beats delivered, no
  TLAST yet) is closed with one extra beat with TDATA zero, TLAST set and the
  packet's TDEST and TUSER. It counts once in ``REG_CNT_DROP`` when that beat
  is taken.
* Beats in flight at the link reset may be lost. What the partner delivers is
  a prefix, in order, of what was accepted before the reset.
* The closing beat carries the TDEST and TUSER of the last beat delivered for
  the packet.

``REG_CNT_DROP`` counts only the packets above and those dropped in
``TS_FAILED``. A packet still open at the input when the die enters
``TS_FAILED`` counts once, at its TLAST beat. A packet sent or delivered in
full does not count, and neither do beats lost in flight. Each count reaches
the link-domain counter within 16 fabric clocks plus 16 link clocks of the
beat that makes it, and then reaches the register through the status mirror
(see `Status`_). A read made just after the last dropped packet can therefore
miss its count.

Every AXI channel follows the same prefix rule as the stream. On each
channel and direction, the partner delivers a prefix of what was accepted
before the link reset, and then everything accepted after the link is up
again. Nothing accepted between the reset and the new link-up crosses.

A response that is being presented at a subordinate port when the link loss
is seen completes its handshake first. From the first completion on, no
response that crossed the link is delivered on that channel until every
completion is given. A response that the fabric gives at the manager port
after the link reset, to a request from before it, never reaches the
partner.

A fabric-domain reset of this die resets the local ports instead, so they
complete nothing (see `Reset of one domain alone`_).

Registers
=========

The register file is an APB4 slave on the sideband clock with zero wait
states. Registers are 32 bits at word-aligned byte addresses. An access to an
address that is not in the map (including a misaligned address) completes
with PSLVERR, reads zero and has no effect. A write to a read-only register
completes with PSLVERR and has no effect. Writes honour ``PSTRB`` byte by
byte. Reserved bits read zero and ignore writes. ``PPROT`` is ignored.

A write takes effect at the clock edge that ends its access phase. A read
returns the value before that edge.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 52

   * - Address
     - Name
     - Access
     - Content
   * - 0x000
     - ``REG_ID``
     - RO
     - ``0x5244_3244``
   * - 0x004
     - ``REG_CTRL``
     - WO
     - retrain and counter clear, reads 0
   * - 0x008
     - ``REG_CFG_LINK``
     - RW
     - rate, forced x32, latency mode
   * - 0x00C
     - ``REG_CFG_OFFSET``
     - RW
     - deterministic offset
   * - 0x010
     - ``REG_CFG_WEIGHT``
     - RW
     - arbitration weights
   * - 0x014
     - ``REG_CFG_DWELL``
     - RW
     - sweep dwell and settle
   * - 0x018
     - ``REG_CFG_EYE``
     - RW
     - minimum eye, drift hysteresis
   * - 0x01C
     - ``REG_CFG_REPLAY``
     - RW
     - replay timer, expiries before retrain
   * - 0x020
     - ``REG_CFG_TRAIN``
     - RW
     - step timeout, attempts
   * - 0x024
     - ``REG_CFG_B_AGE``
     - RW
     - B age limit
   * - 0x028
     - ``REG_CFG_SB``
     - RW
     - sideband timeout
   * - 0x040
     - ``REG_STATUS``
     - RO
     - training and link status
   * - 0x044
     - ``REG_LATENCY``
     - RO
     - D
   * - 0x048 to 0x050
     - ``REG_RX_FAIL0`` to ``2``
     - RO
     - failed lanes of the receive map
   * - 0x054 to 0x05C
     - ``REG_TX_FAIL0`` to ``2``
     - RO
     - failed lanes of the transmit map
   * - 0x060
     - ``REG_CNT_CRC``
     - RO
     - flits with a bad CRC
   * - 0x064
     - ``REG_CNT_REPLAY``
     - RO
     - replays started
   * - 0x068
     - ``REG_CNT_TIMER``
     - RO
     - replay timer expiries
   * - 0x06C
     - ``REG_CNT_LATE``
     - RO
     - late (replayed) flits in deterministic mode
   * - 0x070
     - ``REG_CNT_RETRAIN``
     - RO
     - retrains started
   * - 0x074
     - ``REG_CNT_SB_RETX``
     - RO
     - sideband retransmissions
   * - 0x078
     - ``REG_CNT_DROP``
     - RO
     - stream packets dropped or closed at a link reset or in FAILED
   * - 0x07C
     - ``REG_LINKUP_CYCLES``
     - RO
     - link clocks of the last training
   * - 0x080
     - ``REG_IRQ_STATUS``
     - W1C
     - interrupt causes
   * - 0x084
     - ``REG_IRQ_ENABLE``
     - RW
     - interrupt enables
   * - 0x090
     - ``REG_RMT_ADDR``
     - RW
     - remote access address
   * - 0x094
     - ``REG_RMT_WDATA``
     - RW
     - remote access write data
   * - 0x098
     - ``REG_RMT_CTRL``
     - RW
     - remote access start and direction
   * - 0x09C
     - ``REG_RMT_STATUS``
     - RO
     - remote access status
   * - 0x0A0
     - ``REG_RMT_RDATA``
     - RO
     - remote access read data
   * - 0x100 + 4 x lane
     - ``REG_LANE``
     - RO
     - status of physical lane 0 to 67 (up to 0x20C)

Shadowed settings
-----------------

``REG_CFG_LINK`` to ``REG_CFG_B_AGE`` are shadow registers. Their values are
mirrored continuously into the link domain, and the sequencer captures the
mirrored values when training starts (see `Settings`_). A written value
therefore takes effect at the next retrain, never in the middle of one, and a
write alone never starts a retrain. ``REG_CFG_SB`` is in the sideband domain
and takes effect at once.

A write reaches the link domain within 16 sideband clocks plus 16 link clocks.
A retrain requested through ``REG_CTRL`` travels in the same mirror as the
settings, so it always uses every setting written before it. Requests made
faster than the mirror merge into one. After a link-domain reset the
first mirror to arrive may have been launched before the reset and held in
the crossing, so it only sets the reference for later retrain and clear
requests. The settings are taken from the second mirror, which arrives within
16 sideband clocks plus 20 link clocks after the reset ends, and the
sequencer captures them no earlier. A retrain request that arrives with
either mirror is merged into the training that the reset starts, and a
sideband-domain reset never causes a retrain request.

Configuration fields
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 10 42

   * - Register
     - Field
     - Bits
     - Reset
     - Meaning
   * - ``REG_CTRL``
     - ``RETRAIN``
     - 0
     - 0
     - write 1 to request a retrain
   * -
     - ``CNT_CLEAR``
     - 1
     - 0
     - write 1 to clear the link-domain counters
   * - ``REG_CFG_LINK``
     - ``RATE``
     - 1:0
     - 3
     - requested rate (``rate_e``)
   * -
     - ``FORCE_X32``
     - 2
     - 0
     - run both directions x32
   * -
     - ``LAT_DET``
     - 3
     - 0
     - deterministic latency mode
   * - ``REG_CFG_OFFSET``
     - ``OFFSET``
     - 7:0
     - 64
     - commit time after launch, link clocks
   * - ``REG_CFG_WEIGHT``
     - ``WEIGHT_AXI``
     - 7:0
     - 4
     - AXI class weight
   * -
     - ``WEIGHT_STREAM``
     - 15:8
     - 4
     - stream class weight
   * - ``REG_CFG_DWELL``
     - ``DWELL``
     - 15:0
     - 512
     - sweep dwell per code, words
   * -
     - ``SETTLE``
     - 23:16
     - 16
     - settle time per code, words
   * - ``REG_CFG_EYE``
     - ``MIN_EYE``
     - 6:0
     - 12
     - minimum window, steps
   * -
     - ``HYST``
     - 15:8
     - 8
     - drift tracker hysteresis, votes (values below 4 act as 4)
   * - ``REG_CFG_REPLAY``
     - ``REPLAY_TIMER``
     - 15:0
     - 512
     - replay timer, link clocks
   * -
     - ``TIMER_RETRAIN``
     - 19:16
     - 4
     - expiries in a row before a retrain
   * - ``REG_CFG_TRAIN``
     - ``STEP_TIMEOUT``
     - 15:0
     - 2048
     - step timeout, units of 64 link clocks
   * -
     - ``ATTEMPTS``
     - 19:16
     - 3
     - attempts before ``TS_FAILED``
   * - ``REG_CFG_B_AGE``
     - ``B_AGE``
     - 7:0
     - 32
     - B age limit, link clocks
   * - ``REG_CFG_SB``
     - ``TIMEOUT``
     - 15:0
     - 1024
     - sideband retransmission timeout, sideband clocks

Status
------

Status, counters and lane status are kept in the link domain and mirrored
continuously into the sideband domain, so an APB read never waits on the link
clock. A change in the link domain is visible to APB reads within 16 sideband
clocks plus 16 link clocks.

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 52

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``REG_STATUS``
     - ``STATE``
     - 4:0
     - training state (``train_state_e``)
   * -
     - ``ACTIVE``
     - 5
     - state is ``TS_ACTIVE``
   * -
     - ``FAILED``
     - 6
     - state is ``TS_FAILED``
   * -
     - ``RATE``
     - 8:7
     - rate in use
   * -
     - ``OFFSET_SMALL``
     - 9
     - ``OFFSET`` is below D plus the check pipeline
   * -
     - ``SB_UP``
     - 10
     - sideband up, read directly in the sideband domain
   * -
     - ``RX_WIDTH``
     - 13:12
     - width of the receive map (``width_e``)
   * -
     - ``TX_WIDTH``
     - 15:14
     - width of the transmit map (``width_e``)
   * - ``REG_LATENCY``
     - ``D``
     - 7:0
     - D from the last MARKER
   * - ``REG_RX_FAIL0``
     - ``FAILED``
     - 31:0
     - failed receive lanes 31 to 0, bit ``l`` for lane ``l``, all 0 at x32
   * - ``REG_RX_FAIL1``
     - ``FAILED``
     - 31:0
     - failed receive lanes 63 to 32
   * - ``REG_RX_FAIL2``
     - ``FAILED``
     - 3:0
     - failed receive lanes 67 to 64
   * - ``REG_TX_FAIL0`` to ``2``
     - ``FAILED``
     -
     - the same for the transmit map
   * - ``REG_LANE``
     - ``CODE``
     - 5:0
     - delay code in use
   * -
     - ``WINDOW``
     - 14:8
     - widest zero-error window, steps
   * -
     - ``FAIL_SWEEP``
     - 16
     - lane failed the sweep
   * -
     - ``FAIL_CORR``
     - 17
     - lane failed correlation

The mirrored registers are ``REG_STATUS`` except ``SB_UP``, ``REG_LATENCY``,
``REG_RX_FAIL0`` to ``2``, ``REG_TX_FAIL0`` to ``2``, ``REG_CNT_CRC`` to
``REG_CNT_RETRAIN``, ``REG_CNT_DROP``, ``REG_LINKUP_CYCLES`` and ``REG_LANE``.
After a reset of either domain they read zero until the first mirror that
follows the reset arrives, within 16 sideband clocks plus 16 link clocks after
the reset ends (the later one when both domains are reset). After a
link-domain reset that mirror was launched after the reset, so no value from
before the reset is read again. A link-domain reset alone clears the
registers within 4 sideband clocks after it is asserted. The table gives what
a read returns from the first APB access after the reset ends.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Reset
     - Mirrored registers before the first mirror
     - Mirrored registers after the first mirror
     - ``SB_UP`` and ``REG_CNT_SB_RETX``
     - ``REG_IRQ_STATUS``, ``REG_RMT_STATUS`` and ``REG_RMT_RDATA``
   * - sideband domain
     - 0
     - link-domain values, event counters unchanged
     - 0 (the sideband is down)
     - 0
   * - link domain
     - 0
     - link-domain values, event counters counting from 0
     - kept
     - kept
   * - both
     - 0
     - link-domain values, event counters counting from 0
     - 0 (the sideband is down)
     - 0

Counters
--------

``REG_CNT_CRC``, ``REG_CNT_REPLAY``, ``REG_CNT_TIMER``, ``REG_CNT_LATE`` and
``REG_CNT_RETRAIN`` are 32-bit event counters in the link domain. Each counts
one per event and saturates at ``0xFFFF_FFFF``. They clear on a link-domain
reset and when 1 is written to ``REG_CTRL.CNT_CLEAR``, which clears nothing
else.

``REG_CNT_RETRAIN`` counts the retrain requests that a die acts on in
``TS_ACTIVE``: its own local causes and ``SBM_RETRAIN`` from the partner. Each
retrain therefore counts once on each die. A training that a reset of either
die starts is not a retrain and is not counted. This covers the die's own
link-domain or fabric-domain reset, and the partner's reset, which reaches the
die as ``SBM_CAPS`` in ``TS_ACTIVE``. ``SBM_FAIL`` from the partner in
``TS_ACTIVE`` continues the training that the partner has not finished, and
is not counted either.

``REG_CNT_SB_RETX`` is kept by the sideband, clears on a sideband-domain
reset and wraps at 2^32. ``REG_CNT_DROP`` clears on a link-domain reset.
``REG_LINKUP_CYCLES`` holds the link clocks from the start of the last
completed training to ``TS_ACTIVE``.

The counters reach the registers through the status mirror (see `Status`_),
so a read returns the count as it stood when the last mirror was taken. A
late flit is counted in the link domain 2 link clocks after its commit cycle
begins. A read of ``REG_CNT_LATE`` that starts 16 sideband clocks plus 18
link clocks after the commit cycle of a late flit therefore includes that
flit.

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Cause
     - Recorded when
   * - 0
     - ``LINK_UP``
     - the link enters ``TS_ACTIVE``
   * - 1
     - ``LINK_DOWN``
     - the link leaves ``TS_ACTIVE``, including by a link-domain reset
   * - 2
     - ``FAILED``
     - the link enters ``TS_FAILED``
   * - 3
     - ``OFFSET_SMALL``
     - ``OFFSET_SMALL`` rises
   * - 4
     - ``CRC_ERR``
     - a flit with a bad CRC is received
   * - 5
     - ``REMOTE_DONE``
     - a remote access ends (done, timeout or error)

``REG_IRQ_STATUS`` records causes and clears a bit on a write of 1 (W1C).
``REG_IRQ_ENABLE`` resets to 0. ``o_irq`` is high while any bit is set in both
registers. Every cause from the link domain is recorded, even when several
occur between two mirrors. A cause that occurs within 16 sideband clocks plus
16 link clocks before a link-domain reset can be lost with that reset, except
``LINK_DOWN``, which the sideband domain records from the first mirror after
it. Both registers clear on a sideband-domain reset.

Remote-access window
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 10 42

   * - Register
     - Field
     - Bits
     - Reset
     - Meaning
   * - ``REG_RMT_ADDR``
     - ``ADDR``
     - 11:0
     - 0
     - partner register address
   * - ``REG_RMT_WDATA``
     - ``WDATA``
     - 31:0
     - 0
     - data for a remote write
   * - ``REG_RMT_CTRL``
     - ``START``
     - 0
     - 0
     - write 1 to start an access, reads 0
   * -
     - ``WRITE``
     - 1
     - 0
     - 1 for a write, 0 for a read
   * - ``REG_RMT_STATUS``
     - ``BUSY``
     - 0
     - 0
     - access in progress
   * -
     - ``DONE``
     - 1
     - 0
     - last access answered
   * -
     - ``TIMEOUT``
     - 2
     - 0
     - last access timed out
   * -
     - ``ERROR``
     - 3
     - 0
     - last access failed: sideband down or partner session restarted
   * - ``REG_RMT_RDATA``
     - ``RDATA``
     - 31:0
     - 0
     - data of the last remote read answered

A write with ``START`` set while ``BUSY`` is clear starts an access with the
values of ``ADDR``, ``WDATA`` and ``WRITE`` as they are after that write.
``BUSY`` rises and ``DONE``, ``TIMEOUT`` and ``ERROR`` clear. ``ADDR`` and
``WDATA`` may be rewritten while busy without affecting the access. When the
access ends, ``BUSY`` falls and exactly one of ``DONE``, ``TIMEOUT`` or
``ERROR`` is set (``TIMEOUT`` if the sideband reports both), ``RDATA`` is
updated for a read that is done, and ``REMOTE_DONE`` is recorded. While
``BUSY`` is set, ``START`` is ignored without an error, but the ``WRITE`` bit of
the same write is stored.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - APB write of a setting and the capture at a retrain
     - The capture uses the mirrored value present in the link domain. A
       write that reaches the link domain before the capture is used, and a
       later one waits for the next retrain. A write followed by a
       ``REG_CTRL.RETRAIN`` write is always used by that retrain.
   * - remote access and local APB access to one register in one cycle
     - The APB access takes effect first and the remote access within the
       next two sideband clocks.
   * - W1C write of a bit in the cycle its cause is recorded
     - The bit stays set.
   * - ``CNT_CLEAR`` and a counted event close in time
     - Order free: an event within the crossing delay of the clear may or may
       not be counted.
   * - software retrain during training
     - Ignored. The settings captured at the start of the training stay.
   * - software retrain in ``TS_FAILED``
     - A new series of attempts starts with a fresh link layer.
   * - retrain requested by both dies at once
     - Each die retrains once, because a request in a training state is
       ignored.
   * - ``RATE`` written in ``TS_ACTIVE`` without a retrain request
     - No effect until the next retrain, which runs at the new rate. A
       sideband-domain reset, which returns ``RATE`` to its reset value,
       therefore leaves an active link at its rate.
   * - retrain request and link reset together
     - The link reset wins, and training runs with a fresh link layer.
   * - NAK received during a replay
     - The replay restarts from the NAK's ``ack + 1``.
   * - NAK and replay timer expiry together
     - One replay from ``ack + 1``.
   * - flit carrying the ack corrupted during a replay
     - The ack is taken from the next good flit, since every flit carries it.
   * - ``START`` written while busy
     - Ignored.
   * - remote accesses from both dies at once
     - Independent, each answered.
   * - retrain while the receive buffer is full under backpressure
     - Replayed flits already accepted are duplicates and are not unpacked,
       so no unread entry is overwritten.
   * - remote read pending while an APB write to the same register completes
     - The remote read returns the value written by the APB access.
   * - APB access during a link-domain reset
     - Completes with zero wait states. Mirrored registers read zero from 4
       sideband clocks after the reset is asserted (see `Registers`_), and
       settings written meanwhile are mirrored after the reset.
   * - link-domain reset during a remote access
     - No effect on the access, which runs in the sideband domain.
   * - two occurrences of one interrupt cause between two reads
     - The bit is set once. Counters give the number of events.
   * - credit return and credit consumption on one channel in one cycle
     - Both are applied.
   * - sideband request repeated while its register answer is pending
     - The copy is ignored and the single answer is sent when ready.
   * - ``SBM_CAPS`` from the partner in ``TS_ACTIVE``
     - Taken as the partner's restart after a reset, and the die trains again
       as for a retrain (see `Retrain`_).

Bonded build
============

The RTL builds both the x64 build and the bonded build (x128), which this
section specifies.

The bonded build joins two PHY modules into one link, which doubles the raw
bandwidth to 272 GB/s each way at 17.07 GT/s. It is the same ``rd2d_top``
with ``MODULES`` set to 2. The fabric ports keep their widths and behaviour.
Every section above applies to the bonded build except where this section
says otherwise.

Below the protocol layer the bonded build runs two link stacks, stack 0 and
stack 1, in each direction. Each stack is a complete link layer as specified
in `Link layer`_, with its own sequence numbers, replay buffer, replay timer,
NAK state, credits, R and S contexts, straddle positions, B accumulator,
packer and release queue. A stack's flits carry entries of any channel and
the ack, NAK and credit report of the stack with the same number in the
reverse direction. The flit format is unchanged, and no stack number or
extra sequence number is added. Training decides which module carries which
stack, so the link-layer state of a stack never depends on the modules that
trained.

.. list-table::
   :header-rows: 1
   :widths: 22 34 22 22

   * - Part
     - Per module
     - Per link stack
     - Shared
   * - PHY interface
     - 68 lanes and a track lane each way, delay codes, clock code, rate,
       calibrate and ready
     -
     - link clock, reference pulse, multiframe counter
   * - PHY-side units
     - clock calibration with its drift tracker, eye sweep, deskew, lane map
     -
     -
   * - link layer
     -
     - flit send and receive, replay, release queue, credits
     -
   * - protocol
     -
     - send queues and receive buffers of every channel
     - fabric ports, outstanding tables, link-reset completions
   * - control
     -
     -
     - training sequencer, sideband, register file

Parameter
---------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``MODULES``
     - Build
     - Effect
   * - 1
     - x64
     - as specified above
   * - 2
     - x128
     - as specified in this section

PHY ports of the modules
------------------------

Every PHY port of `PHY`_ except ``o_phy_rate`` gains an outer packed
dimension of ``MODULES`` entries, and entry ``m`` belongs to module ``m``.
Physical lane ``l`` of module ``m`` is ``[m][l]`` of the lane ports. With
``MODULES`` of 1 each port has exactly the bits of the x64 build, so the x64
build's ports do not change.

.. list-table::
   :header-rows: 1
   :widths: 28 10 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_phy_tx_data``
     - out
     - ``MODULES`` x 68 x 32
     - transmit word of each physical lane
   * - ``o_phy_tx_track``
     - out
     - ``MODULES`` x 32
     - track lane word
   * - ``i_phy_rx_data``
     - in
     - ``MODULES`` x 68 x 32
     - received word of each physical lane
   * - ``i_phy_rx_track``
     - in
     - ``MODULES`` x 32
     - track lane data samples
   * - ``i_phy_rx_track_edge``
     - in
     - ``MODULES`` x 32
     - track lane edge samples
   * - ``o_phy_rx_dcode``
     - out
     - ``MODULES`` x 68 x 6
     - receive delay code of each lane
   * - ``o_phy_rx_ccode``
     - out
     - ``MODULES`` x 7
     - track lane clock code
   * - ``o_phy_rate``
     - out
     - 2
     - rate select, shared by both modules
   * - ``o_phy_cal_req``
     - out
     - ``MODULES``
     - calibrate request
   * - ``i_phy_cal_done``
     - in
     - ``MODULES``
     - calibrate done
   * - ``i_phy_ready``
     - in
     - ``MODULES``
     - module locked at the selected rate

Both modules run on ``i_link_clk`` and share ``i_ref_pulse`` and the
multiframe counter. Each module has its own forwarded clock on its track
lane.

Placement of the stacks
-----------------------

The placement is decided for each direction at every training by the
receiver of that direction, from the modules that train in it (see
`Training of both modules`_), and is given as a ``place_e`` value.

.. list-table::
   :header-rows: 1
   :widths: 12 18 20 20 30

   * - Code
     - ``place_e``
     - Module 0 carries
     - Module 1 carries
     - Flit enable of each stack
   * - 0
     - ``PLACE_SPLIT``
     - stack 0
     - stack 1
     - its module's rate
   * - 1
     - ``PLACE_M0``
     - both stacks
     - nothing
     - half of module 0's rate
   * - 2
     - ``PLACE_M1``
     - nothing
     - both stacks
     - half of module 1's rate

Code 3 is never sent. When neither module trains in a direction, the attempt
fails. A module that carries nothing keeps sending PRBS on every lane.

On a module that carries both stacks, a flit whose first word is driven at
transmit word count ``w`` belongs to stack ``(w / k) mod 2``, where ``w`` is
counted modulo 32 from the start of the deskew pattern (as in `Lane
mapping`_) and ``k`` is the flit length in words (1 at x64, 2 at x32). The
receiver knows the same count from deskew. Each stack's flit enable is
therefore asserted in every second link clock at x64 and in every fourth at
x32, and every stage of the stack's send pipeline advances only on it, so
a stack that shares its module has a longer send path and a higher
low-latency bound (see `Low-latency mode`_). A replay of the full
buffer takes 2 x 64 link clocks at x64 and 4 x 64 at x32, and
``REPLAY_TIMER`` should be longer than that plus the round trip. A stack
with nothing to send sends an IDLE flit in its own slot, which carries its
ack, NAK and credit report.

Because a stack does not depend on the module that carries it, a retrain may
change the placement and still keep the link-layer state of both stacks. A
module that trains again at a later retrain carries its stack again from
that retrain on. When the two modules carry one stack each at different
widths, each stack runs at its own module's rate. Because the turns below
alternate, a channel then runs at no more than twice the rate of the slower
stack.

The stacks reach the modules through a crossbar that registers the placement
of each direction, so a new placement takes effect one link clock after the
sequencer gives it. Up to the releasing edge of the link-domain reset the
crossbar routes as under ``PLACE_SPLIT`` in both directions whatever
placement it is given, and after that edge it routes the placement it is
given. Module 0
then carries stack 0 and module 1 carries stack 1, and each stack takes the
flit enable and the received flits of its own module.

Deal and merge turns
--------------------

Each channel has a deal turn at the port that sends it and a merge turn at
the partner's port that delivers it. The deal turn names the stack whose send
queue takes the next entry accepted on the channel. The merge turn names the
stack whose receive buffer gives the next entry to the fabric. Both turns
start at stack 0.

.. list-table::
   :header-rows: 1
   :widths: 12 24 24 40

   * - Channel
     - Dealt at
     - Merged at
     - Turn changes
   * - AW
     - subordinate port
     - partner's manager port
     - after every request
   * - AR
     - subordinate port
     - partner's manager port
     - after every request
   * - W
     - subordinate port
     - partner's manager port
     - after two beats or after a beat with WLAST, whichever comes first
   * - B
     - manager port
     - partner's subordinate port
     - after every response
   * - R
     - manager port
     - partner's subordinate port
     - after two beats or after a beat with RLAST, whichever comes first
   * - S
     - stream input
     - partner's stream output
     - after two beats or after a beat with TLAST, whichever comes first

The beat count of W, R and S restarts at every change of stack, so a burst
of five beats puts beats 1 and 2 on one stack, beats 3 and 4 on the other
and beat 5 on the first, and the next burst starts on the second. Each stack
delivers each channel once and in order, so reading every channel in the
same turns restores the order in which the sending port accepted it. A send
queue that is full, or a receive buffer that is empty, for the stack whose
turn it is holds its channel, even when the other stack could take or give
an entry.

Each stack has its own send queue of 16 entries per channel and its own
receive buffers with the depths of `Credits`_. A stack's credits cover only
its own receive buffers. The outstanding limits of `Subordinate port`_ and
the 15 open write bursts of `Manager port`_ apply to the link as a whole.

At a link reset both turns of every channel return to stack 0 when the
fabric side of the reset handshake starts, and are held there until it ends.
This is the handshake that empties the channel's send queues and receive
buffers. From its second fabric clock to its end no entry enters a send queue
or leaves a receive buffer. A request accepted after that handshake is
therefore dealt from stack 0 and waits in its send queue until the link is
active, and the first entry of each channel that arrives from the partner
after the reset is read from stack 0. A fabric-domain reset also returns both
turns to stack 0. A retrain keeps both turns of every channel, because
neither stack loses or repeats an entry.

Training of both modules
------------------------

One sequencer trains both modules with one sideband dialogue, through the
states of `Training`_. Every step runs on both modules at once, and every
barrier waits for both. Both modules run at the same rate, and
``TS_PHY_RATE`` waits for the calibrate handshake and PHY ready of both. The
calibrate request of each module falls when its own calibrate done rises.
Clock calibration, the eye sweep and the drift tracker run on each module
separately. ``FORCE_X32`` applies to both modules.

A module trains in a receive direction when its clock calibration finds the
data edge and its lane map has a width (repair onto its own spares, or x32
on a clean half, as in `Lane mapping`_). Otherwise its map is sent with width
``WIDTH_NONE`` and no failed lanes, and its lanes are left out of the deskew.
A clock calibration that finds no edge on one module does not fail the
attempt, and the drift tracker of that module stays off until the next
attempt. When neither module trains in the receiver's direction, the attempt
fails with reason 3. This is decided at the end of ``TS_CLK_CAL`` when
neither module finds the edge, and otherwise in ``TS_REPAIR``. The receiver
chooses the placement of its direction by the table of `Placement of the
stacks`_.

Cross-module deskew. The partner launches the deskew pattern on both modules
in the same link clock. Lane ``l`` of either module carries the
sequence of ``LANE_SEED[l]``, so both modules send the same patterns, and
each lane is correlated with ``LANE_HEAD[l]`` of its own lane number. Each
lane's arrival is found as on one link. The latest lane and the guard word
are then taken over the lanes of both modules together (136 at most), from
the largest circular gap, so every lane of both modules is delayed to one
common word. The skew ``S_l`` of `Receive`_ may reach 287 bits (8 words plus
31 bits) across all 136 lanes, counted from the earliest lane of either
module.

D check. In ``TS_MARKER`` both stacks are asked to launch a MARKER at once,
in every placement. A stack that shares its module launches in its own slot,
and its receiver measures D as a stack alone on a module of equal delay
would. The barrier waits until both stacks have launched their MARKER and
both have received the partner's. An x32 flit reaches the receive check
pipeline with its second half, a link clock after an x64 flit launched
beside it. When the two modules carry one stack each at different widths,
the check therefore takes one from the D of the stack on the x32 module
before it compares the two. When the values differ, the attempt fails with
reason 5. Otherwise the link goes on, and each stack commits by its own D.

Both dies agree on both maps and the placement of each direction before the
link becomes active, through the messages of `Bonded sideband messages`_.
In ``TS_REPAIR`` a die sends ``SBM_STEP`` 4, ``SBM_MAP`` and ``SBM_MAP1`` in
that order. In ``TS_AGREE`` it waits for the partner's ``SBM_MAP`` and
``SBM_MAP1``, checks their placement, applies both maps and the placement
to its transmitter, and sends ``SBM_MAP_ECHO`` and then ``SBM_MAP1_ECHO``.
It goes on only when both echoes equal its own maps. The second map and the
second echo are sent within the wait of the first, so an attempt keeps the
20 waits and the bound of `Attempts and failure`_.

Retrains and link resets are bond-wide. A retrain cause of either stack or
either module (replay timer expiries, drift headroom) retrains both modules,
keeping both stacks' link-layer state and every turn. Every retrain decides
the placement again, so a retrain can move both stacks onto one module and
a later one can move them back. A link reset discards the link-layer state
of both stacks and restarts the turns as given in `Deal and merge turns`_.

Bonded latency modes
--------------------

Both stacks commit at the same ``OFFSET`` after launch on the common
multiframe, and each stack has its own release queue. Each stack measures D
from its own MARKER. On a module that carries both stacks, stack 0 launches
its MARKER with the first word at multiframe count 0, as on one link, and
stack 1 in its own first slot after that, at count 1 at x64 and 2 at x32.
The receiver of stack 1 subtracts that count from its counter value at
arrival, so both stacks report the D of the module. These counts follow from
the slot rule of `Placement of the stacks`_ because the deskew pattern starts
at a multiframe count that is a multiple of 4, so the transmit word count and
the multiframe counter agree modulo 4.

In deterministic mode the two stacks drop flits in lockstep. A stack falls
behind when its receiver drops a flit, whether by its own rules (a bad CRC,
an unexpected sequence number, or a drop behind a dropped flit that was
unpacked) or by force as below. It stays behind until its receiver next
checks a flit with a good CRC, of kind DATA or REPLAY, with the expected
sequence number and not dropped behind an earlier flit. In that check clock
it holds nothing off. While one stack is behind, and in the check clock of
its own drop, the other stack's receiver drops every DATA flit that it would
otherwise accept as if it had a bad CRC. On a module that carries both
stacks, the first flit dropped this way is the other stack's next flit. A
link reset, a disabled receiver and low-latency mode clear the state.

The hold lasts through IDLE flits. A stack that has lost a flit may have
nothing more to send while it waits for its replay, or for its replay timer
when the replay itself was lost, and the other stack's DATA flits that
arrive meanwhile carry entries that the merge would hold behind the lost
ones.

The forced drop follows `Sequence numbers and replay`_, so it sends the NAK
only when none is outstanding and drops the flits behind it as any bad CRC
does, and both stacks replay together. Its ack, NAK and credit report are
still taken, because its CRC is good. It is not counted in ``REG_CNT_CRC``
and records no ``CRC_ERR`` cause. It puts its own stack behind from the next
clock, so the first stack is held off in turn once it takes its replay, until
the forced stack takes its own. A duplicate dropped without a NAK starts
nothing. The forced drop is decided in the check clock of the flit and adds
no link clock to the receive path.

A flit of the other stack that is not such a DATA flit is taken or dropped
by its own rules. An IDLE or MARKER flit carries no entry, and a REPLAY
flit is late in any case. A REPLAY flit is never forced, because two stacks
whose replays arrive a link clock apart would otherwise drop each other's
replays until the replay timer expires.

Cross-module deskew makes the arrival clocks of both modules equal, so until
a stack's replay begins to arrive, a beat that the merge holds behind one of
its lost beats is itself on a dropped flit, replayed, late and counted. The
rest of the replay arrives after the hold has ended. When a flit of it
arrives more than ``OFFSET`` - D - 3 link clocks after an on-time DATA flit
of the other stack, the merge holds that flit's entries behind replayed
ones that commit later. The hold does not cover this case, because it would have to
last as long as the longer of two replays, and two stacks with replays of
different length would then keep forcing each other's new flits for as long
as traffic lasts. When the two modules carry one stack each at different
widths, the merge also holds on-time entries behind entries of the slower
stack. Every such wait is counted by the rule of `Merge holds`_, so in the
bonded build the rules of `Deterministic mode`_ hold for every entry that is
neither on a late flit nor counted there.

In low-latency mode the stacks replay independently. Each stack has the
low-latency bound that `Low-latency mode`_ gives for its width and for a
module of its own or a shared one, and the merge adds no link clock to it.

Merge holds
~~~~~~~~~~~

In deterministic mode the bonded build counts every entry that reaches the
fabric crossing later than its own stack would have given it, because the
merge turn waits on the other stack. An entry is a request of AW or AR, a
response of B, or a beat of W, R or S. The count is in entries, summed over
the six channels, and kept per stack: an entry of stack 0 adds one to
``REG_CNT_HELD`` and an entry of stack 1 to ``REG_S1_CNT_HELD`` (see `Bonded
registers`_). Low-latency mode counts nothing, and the x64 build has neither
register.

Publish cycle. ``N(t)``, the published count of one channel of one stack in
link cycle ``t``, counts the entries that the channel's receive buffer has
handed to its fabric crossing. For AW, AR and B it follows the commit
pointer by at most one entry per link clock, ``N(t) = min(commit(t), N(t -
1) + 1)``, so entry ``k`` of a flit's group is published at ``C + k`` when
the channel has no earlier entry still waiting, as `Deterministic mode`_
gives. For W, R and S, whose two banks each publish one entry per link
clock, ``N(t) = min(commit(t), N(t - 1) + 2)``. A flit carries at most two
entries of W, R or S, so these are published in their flit's commit cycle. The publish
cycle ``P`` of the stack's ``i``-th entry of the channel (counted from 0 at
the last link reset) is the first cycle with ``N(P) > i``. The publish cycle
is the stack's own commit clock for that entry: without the merge it would
reach the fabric a fixed crossing time after ``P``, as on one link.

Merge order. The merge turn of `Deal and merge turns`_ cuts each stack's
entries of a channel into groups, counted from 0 at the last link reset: a
group of AW, AR or B is one entry, and a group of W, R or S ends after its
second beat or at a beat with LAST. The merge gives group 0 of stack 0,
group 0 of stack 1, group 1 of stack 0, group 1 of stack 1, and so on.

Rule. Let ``Q`` be the publish cycle of the last entry of the group that
comes right before the entry's own group in merge order and belongs to the
other stack: for an entry of stack 1 in group ``j``, the last entry of stack
0's group ``j``, and for an entry of stack 0 in group ``j`` of at least 1,
the last entry of stack 1's group ``j`` - 1. The entry is held, and counted,
when ``Q`` is later than its own publish cycle ``P``, which includes the
case where that entry has not yet arrived in cycle ``P``. When ``Q`` equals
``P`` the entry is not held, and the entries of stack 0's group 0 are never
held. Every earlier entry in merge order is published by
``Q`` (each stack publishes in order), so the rule names exactly the entries
that wait at the merge for an entry of the other stack.

The count follows the rule alone. It does not depend on when the fabric
reads, so an entry is counted even when fabric backpressure would have held
it as long, and fabric backpressure never makes an entry held. It counts
entries of on-time and late flits alike. A held entry is counted in its
stack's counter within 6 link clocks after its publish cycle, through the
same counter path and status mirror as ``REG_CNT_LATE``, so a read that
starts 16 sideband clocks plus 22 link clocks after the publish cycle
includes it.

``REG_CNT_LATE`` and ``REG_S1_CNT_LATE`` keep counting late flits, replayed
or with ``OFFSET`` below D + 3, as in `Deterministic mode`_. An entry of a
late flit that the merge also holds counts in both, once as part of its
flit and once as an entry. The requirement of identical latency applies to
every entry that is neither on a flit counted in ``REG_CNT_LATE`` or
``REG_S1_CNT_LATE`` nor counted in ``REG_CNT_HELD`` or ``REG_S1_CNT_HELD``:
such an entry is published at ``P`` as on one link, and reaches the fabric a
crossing time after it, behind only the fabric's own reads of the entries
ahead of it.

When each module carries one stack at the same width and no flit is
dropped, both stacks commit every flit ``OFFSET`` link clocks after its
launch, so an entry is held only when the sending die launched the entry
before it in merge order later than the entry itself. The count then stays
at zero, unless a send-side wait that differs between the two stacks
(credits of one stack, slot arbitration, a full flit or the B accumulator)
launches an entry of one stack after the entry that follows it on the other
stack. Such a wait is counted like any other. With a fabric clock several
times the link clock, as at 4.27 GT/s, both beats of a W, R or S group can
reach stack 0's send queue in one link clock, and the second beat then ends
in the stack's next flit, while the first beat of the group that follows on
stack 1 fits the flit that stack 1 launches in that link clock. That beat is
held, and counted, for a link clock. When
both stacks share a module, a stack's slot comes a link clock after the
other's, so an entry dealt to stack 0 can be launched in the slot before the
entry ahead of it on stack 1 and is then held and counted, for a link
clock.

The rule is decided in the link domain, from the commit pointers of both
stacks and the LAST bits written to the W, R and S receive buffers, by
following the merge order over the publish cycles. It is exact against the
commit clock, independent of fabric backpressure and of the phase of the
fabric clock, and needs no crossing other than the existing counter mirror.
A mark made at the fabric side, where the turn waits on an empty buffer,
would depend on the fabric's reads and on the crossings of both stacks.

Bonded sideband messages
------------------------

The bonded build adds two message codes and uses bits that are zero in the
x64 build. Unlisted payload bits are zero as in `Message codes`_.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Code
     - Value
     - Payload
   * - ``SBM_CAPS``
     - 0x10
     - as on one link, and [47] bonded build. The depth fields give the
       depth of each stack's receive buffers, the same for both stacks.
   * - ``SBM_MAP``
     - 0x12
     - module 0's map as on one link, width ``WIDTH_NONE`` when module 0
       carries no stack, and [34:33] placement of the sender's receive
       direction (``place_e``)
   * - ``SBM_MAP_ECHO``
     - 0x13
     - bits [44:0] of the ``SBM_MAP`` it answers, [47:45] sender's epoch
   * - ``SBM_MAP1``
     - 0x16
     - module 1's map in the ``SBM_MAP`` format, with the same placement
       at [34:33], [47:45] sender's epoch
   * - ``SBM_MAP1_ECHO``
     - 0x17
     - bits [44:0] of the ``SBM_MAP1`` it answers, [47:45] sender's epoch
   * - ``SBM_FAIL``
     - 0x15
     - as on one link, with two more reasons in [2:0]: 5 unequal D, 6
       partner of the other build

``SBM_MAP1`` and ``SBM_MAP1_ECHO`` follow the rules of ``SBM_MAP`` and
``SBM_MAP_ECHO``. They are taken only with the partner's current epoch, and
a second copy within one attempt is ignored. A die sends ``SBM_MAP`` before
``SBM_MAP1``. The x64 build sends placement 0 in ``SBM_MAP``, reads no
placement and ignores ``SBM_MAP1`` and ``SBM_MAP1_ECHO``.

Both builds compare bit 47 of the partner's ``SBM_CAPS`` with their own
build when the capabilities exchange completes. A die whose partner is of
the other build fails the attempt there with reason 6, so such a pair never
leaves ``TS_CAPS`` and ends each series of attempts in ``TS_FAILED``.

A die that receives maps whose placement field differs between ``SBM_MAP``
and ``SBM_MAP1``, or does not follow from their widths, fails the attempt
with reason 3. Two maps of width ``WIDTH_NONE`` give no placement. The check
is made in ``TS_AGREE`` once both maps have arrived, before either is
applied or echoed.

Bonded registers
----------------

Settings apply to both modules and both stacks. These registers report
module 0 or stack 0 in the bonded build, and their module 1 or stack 1
copies are given below:

* module 0: ``REG_STATUS.RX_WIDTH`` and ``TX_WIDTH`` (``WIDTH_NONE`` when
  module 0 carries no stack), ``REG_RX_FAIL0`` to ``2``, ``REG_TX_FAIL0`` to
  ``2`` and ``REG_LANE``;
* stack 0: ``REG_CNT_CRC``, ``REG_CNT_REPLAY``, ``REG_CNT_TIMER`` and
  ``REG_CNT_LATE``.

Every other register is bond-wide. ``REG_LATENCY`` holds the D of stack 0,
``REG_STATUS.OFFSET_SMALL`` is set when ``OFFSET`` is below D + 3 of either
stack, and ``CRC_ERR`` is recorded for a bad CRC on either stack. A flit with a bad CRC
counts on the stack that owns its slot. The new addresses below are not in
the map of the x64 build.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 52

   * - Address
     - Name
     - Access
     - Content
   * - 0x0A4
     - ``REG_BOND_STATUS``
     - RO
     - placement of both directions, module 1 widths
   * - 0x0A8 to 0x0B0
     - ``REG_M1_RX_FAIL0`` to ``2``
     - RO
     - failed lanes of module 1's receive map
   * - 0x0B4 to 0x0BC
     - ``REG_M1_TX_FAIL0`` to ``2``
     - RO
     - failed lanes of module 1's transmit map
   * - 0x0C0
     - ``REG_S1_CNT_CRC``
     - RO
     - flits of stack 1 with a bad CRC
   * - 0x0C4
     - ``REG_S1_CNT_REPLAY``
     - RO
     - replays started by stack 1
   * - 0x0C8
     - ``REG_S1_CNT_TIMER``
     - RO
     - replay timer expiries of stack 1
   * - 0x0CC
     - ``REG_S1_CNT_LATE``
     - RO
     - late flits of stack 1 in deterministic mode
   * - 0x0D0
     - ``REG_CNT_HELD``
     - RO
     - entries of stack 0 held by the merge in deterministic mode (see
       `Merge holds`_)
   * - 0x0D4
     - ``REG_S1_CNT_HELD``
     - RO
     - entries of stack 1 held by the merge in deterministic mode
   * - 0x300 + 4 x lane
     - ``REG_M1_LANE``
     - RO
     - status of module 1's physical lane 0 to 67 (up to 0x40C), fields as
       ``REG_LANE``

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 52

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``REG_BOND_STATUS``
     - ``RX_PLACE``
     - 1:0
     - placement of the receive direction (``place_e``)
   * -
     - ``TX_PLACE``
     - 3:2
     - placement of the transmit direction (``place_e``)
   * -
     - ``M1_RX_WIDTH``
     - 5:4
     - width of module 1's receive map (``width_e``)
   * -
     - ``M1_TX_WIDTH``
     - 7:6
     - width of module 1's transmit map (``width_e``)

The module 1 and stack 1 registers are mirrored, cleared and saturated as
their module 0 and stack 0 copies are. ``REG_CNT_HELD`` and
``REG_S1_CNT_HELD`` are 32-bit link-domain counters mirrored, cleared and
saturated as ``REG_CNT_LATE`` is, and each adds in one link clock every entry
of its stack that `Merge holds`_ counts in that clock. ``REG_BOND_STATUS`` is a mirrored
register as well, so it reads zero after a reset of either domain until the
first mirror arrives, as `Status`_ gives for the other mirrored registers.

The placement and widths are updated when the link enters ``TS_ACTIVE``.
They keep the values of the last active link while a retrain or a failed
attempt runs, and a link-domain reset clears them, so ``REG_BOND_STATUS``
reads 0 from that reset until the link next enters ``TS_ACTIVE``. The failed
lanes in ``REG_M1_RX_FAIL0`` to ``2`` and ``REG_M1_TX_FAIL0`` to ``2`` follow
module 1's maps at once, as those of module 0 do.

Bonded errors
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - flit with a bad CRC, lost flit, on one stack
     - That stack replays and counts, as on one link. In deterministic mode
       the other stack drops in lockstep and replays too.
   * - one module does not train in one direction
     - Both stacks share the other module in that direction at half rate.
       The link goes active and no transaction is lost.
   * - neither module trains in one direction
     - The attempt fails with reason 3.
   * - unequal D on the two modules
     - The attempt fails with reason 5.
   * - partner of the other build
     - Every attempt fails with reason 6.
   * - placement in ``SBM_MAP`` and ``SBM_MAP1`` unequal, or not following
       from the widths
     - The attempt fails with reason 3.
   * - echo of either map differs from the map sent
     - The attempt fails with reason 4.
   * - replay timer expiries on either stack, drift headroom on either module
     - Both modules retrain and both stacks keep their state.
   * - link reset
     - Both stacks discard their state, the turns restart as in `Deal and
       merge turns`_, and the completions of `Link-reset completions`_ are
       made once for the link.

Protocol model
--------------

A Murphi model of the turns, run by ``make model``, checks them at the
smallest size at which requests collide. It has one direction with two
in-order link stacks on two modules, a single-entry channel of three
requests (turn after every entry) and a beat channel of bursts of 2, 3 and
1 beats (turn after two beats or a LAST beat), with one entry per send queue
and receive buffer. Two retrains may move the stacks onto one module and
back, and one link reset may happen with requests accepted before the link
is active. The model checks that each channel's entries arrive once and in
order, with gaps only for entries accepted before the last send-queue flush,
that every W-like beat joins its own burst, that a quiet channel has equal
deal and merge turns and the oldest entry in flight sits on the merge turn's
stack, and that every accepted entry can still be delivered.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Turn restart
     - Result
   * - as specified
     - no error in 115,120 states and 497,553 rules fired
   * - both turns at link-layer init (``RESTART_IN_FLUSH`` false)
     - Request 0 leaves the deal turn at stack 1 and the link resets.
       Requests X and Y are then dealt to stacks 1 and 0 from the stale
       turn, the turns restart, and the partner delivers Y before X.
   * - deal turn in the flush, merge turn at link-layer init
     - no error, because no entry reaches a receive buffer between its flush
       and link-layer init

The deal turn must therefore restart in the send-queue flush. The merge turn
may restart at any point from the receive-buffer flush to the first commit
after the link reset.

Crypto build
============

The crypto build adds confidentiality and integrity to the flits of every
secure stream at one flit per link clock. It is the same ``rd2d_top`` with
the parameter ``CRYPTO`` set to 1, and it exists for both values of
``MODULES``. Every section above applies to it except where this section
says otherwise. With ``CRYPTO`` of 0 the block is exactly as specified above.

The cipher is AES-256 in counter mode with the GHASH authenticator of GCM,
as defined in NIST SP 800-38D, Recommendation for Block Cipher Modes of
Operation: Galois/Counter Mode (GCM) and GMAC, truncated to 96 bits. Flits
are protected in groups called epochs. The slots of a secure stream are
encrypted after the packer and before the header merge, CRC and replay
buffer, so a replayed flit is resent exactly as stored and never uses the
keystream a second time. The header stays in clear. The receiver decrypts
and checks only flits that it has accepted in order, so drops, replays and
retrains never move the crypto state, and it commits the entries of an
epoch to the fabric only when the MAC of every secure stream of that epoch
has checked.

When no stream is secure at link-layer init, the crypto pipelines are
bypassed until the next link-layer init. The block then sends and receives
exactly as a build with ``CRYPTO`` of 0, with the same latency.

Crypto parameter
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``CRYPTO``
     - Effect
   * - 0
     - no crypto units, header bits 94:90 zero, ``TAG_MAC`` never sent
   * - 1
     - as specified in this section

Secure streams
--------------

Each direction carries four streams. The setting ``REG_CRYPT_CFG.SECURE``
makes each stream secure or clear, for both directions.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Stream
     - Traffic
     - Slot tags
   * - 0
     - every AXI4 channel (AW, W, B, AR, R) of the direction
     - ``TAG_AW`` to ``TAG_R_DATA_LAST`` (1 to 9)
   * - 1
     - AXI4-Stream beats that no matcher takes
     - ``TAG_S_HDR`` to ``TAG_S_DATA_LAST`` (10 to 12)
   * - 2
     - AXI4-Stream beats taken by matcher 2
     - as stream 1
   * - 3
     - AXI4-Stream beats taken by matcher 3
     - as stream 1

The stream input classifies each packet by the TDEST of its first beat.
Matcher 2 takes the packet when ``TDEST & MASK2`` equals ``VALUE2``,
otherwise matcher 3 takes it when ``TDEST & MASK3`` equals ``VALUE3``,
otherwise it goes to stream 1. A value with a bit set outside its mask
never matches, which is the reset state. Every beat of a packet travels in
the stream of its first beat, whatever its own TDEST, until the beat with
TLAST. The S channel keeps a single send queue and receive buffer, so beats
keep the order in which the stream input accepted them.

A DATA flit holds slots of stream 0 and the slots of at most one of streams
1 to 3, which ``sstream`` names. The packer closes stream packing in a flit
when the next stream beat belongs to another stream, and that beat starts in
the next flit. A flit without stream slots has ``sstream`` 0.

Flit fields
-----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Value in a DATA flit that belongs to an epoch
   * - ``sstream``
     - the stream of the flit's ``TAG_S_*`` slots, 0 when it has none
   * - ``kset0``
     - key set under which stream 0's slots are encrypted, 0 when stream 0
       is clear in the flit
   * - ``ksetn``
     - key set of the stream named in ``sstream``, 0 when that stream is
       clear in the flit or ``sstream`` is 0
   * - ``eend``
     - 1 in the last flit of the epoch

A DATA flit belongs to an epoch when it holds a slot other than ``TAG_MAC``
or has ``eend`` set, as the flit that ends an open epoch when nothing is
eligible does, even when it also holds MAC slots. Any other DATA flit, of MAC
slots alone or of no slot, belongs to no epoch, and its bits 94:90 are zero. A REPLAY flit carries the fields of its DATA flit
unchanged. IDLE and MARKER flits have the fields zero.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Slot type
     - Bits
     - Field
   * - ``mac_slot_t``
     - 95:0
     - MAC: byte ``i`` of the truncated tag at bits ``8*i +: 8``
   * -
     - 97:96
     - stream
   * -
     - 103:98
     - zero
   * -
     - 127:104
     - bits 23:0 of the invocation counter of the epoch

Slot contents of a secure stream are ciphertext. ``TAG_MAC`` slots are sent
in clear and are not authenticated.

Epochs
------

Each link stack divides its DATA flits into epochs. An epoch begins with the
first DATA flit that holds a slot other than ``TAG_MAC`` and ends with the
flit that has ``eend`` set. The packer sets ``eend`` in the ``EPOCH``-th
flit of the epoch. When an epoch is open at a flit enable at which no
message is eligible (see `Arbitration and packing`_), the packer packs a
DATA flit with ``eend`` set that holds no message, which ends the epoch. A
queue blocked by credit therefore ends the epoch too. This keeps an entry
from waiting for traffic that may never come, and keeps the credits that
the epoch holds from blocking the entries that would end it. The remainder
of a straddling beat is always eligible, so a flit from which a beat
straddles ends its epoch only by count, and the remainder opens the next
epoch. ``EPOCH`` is read at the start of each epoch. A retrain does not end
an epoch, and an epoch that is open at a retrain goes on with the first
flits packed after it.

The MAC slots of an epoch whose last flit has sequence number ``s`` travel
in flit ``s + 12``, and only there. While an epoch waits for its MAC slots,
the packer packs a DATA flit at every flit enable at which the replay
buffer takes one, holding no message when none is eligible. A flit holds
the MAC slots of at most one epoch, at most 4, in stream order. They come
first in the flit, and the remainder of a straddling beat follows them, not
in slot 0 as in `Messages`_, so the MAC slots and a remainder of at most 8
slots always fit. The distance of 12 flits leaves the send side's GHASH the
time it needs at one flit per link clock, because the tag of an epoch is
ready 9 link clocks after its last flit leaves the keystream XOR, and flit
``s + 12`` reaches the MAC fill 12 link clocks after flit ``s`` at the
earliest. At the receiver the MAC slots of an epoch at one flit per link
clock arrive within the time that the keystream takes for the epoch's last
flit, so they add no latency there.

A secure stream sends a MAC for an epoch when it carried at least one slot
in a flit of the epoch in which it was secure. An epoch in which no secure
stream carried a slot has no MAC slots and is checked when its last flit is
accepted.

Counter blocks
--------------

Every stream has its own 256-bit key and 31-bit fixed field, taken from the
active key set of the side (see `Keys`_). Each link stack keeps a 64-bit
transmit invocation counter per stream, and the receiver the matching
receive counter. A stream's counter names the next epoch in which the stream
will carry a secure slot, and it advances by one at the end of every such
epoch, so the counter and the MAC of a stream correspond one to one.

Blocks are byte strings of 16 bytes, and integers are written into them most
significant byte first, as in GCM. With the stack number ``m`` (0 in the x64
build) and the stream's counter ``c`` for the epoch:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Block
     - Bytes
     - Content
   * - IV
     - 0 to 3
     - ``FIXED * 2 + m`` as a 32-bit integer
   * -
     - 4 to 11
     - ``c`` as a 64-bit integer
   * - ``J0``
     - 0 to 15
     - IV, then the 32-bit integer 1
   * - counter block of slot ``k`` of flit ``j``
     - 0 to 15
     - IV, then the 32-bit integer ``2 + 15*j + k``

``j`` counts the DATA flits of the epoch from 0 and ``k`` is the slot index
0 to 14. Within an epoch no two slots share a counter block, and the block
counters run from 2 to 481 at most, so ``J0`` is never a counter block.

Slot ``k`` of a flit is the 16 flit bytes ``12 + 16*k`` to ``27 + 16*k``.
Its ciphertext is its plaintext XOR ``AES-256(key, counter block)``, byte
for byte in that order. Only the slots of a secure stream are encrypted,
each with its own stream's key. EMPTY slots, ``TAG_MAC`` slots and the slots
of a clear stream are sent as they are.

Authentication
--------------

For each secure stream that sends a MAC for the epoch, GHASH with
``H = AES-256(key, 0)`` takes these blocks in this order:

#. for every DATA flit of the epoch in which the stream is secure, in
   sequence order: the flit's header block, and then the ciphertext of each
   of the stream's slots in the flit in ascending slot order;
#. the length block: the number of header-block bits as a 64-bit integer,
   then the number of ciphertext bits as a 64-bit integer.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Header-block bytes
     - Content
   * - 0
     - ``seq``
   * - 1 to 8
     - ``tags`` (header bits 89:30) as a 64-bit integer, least significant
       byte first, with bits 63:60 zero
   * - 9
     - header bits 94:90 at bits 4:0, bits 7:5 zero
   * - 10 to 15
     - zero

A stream keeps one key set for every flit of an epoch, because a key switch
is made only between epochs. The header blocks of the flits that come before
the first flit naming the stream's key set are hashed under that set too.
The receiver learns the set only from that flit, so it hashes those header
blocks under both of its sets and keeps the sum of the set named.

The tag is ``T = GHASH ^ AES-256(key, J0)``, and the MAC is bytes 0 to 11 of
``T``. GHASH and its multiplication in GF(2^128) are those of GCM. The
header fields ``kind``, ``ack``, ``nak``, ``credit_ch`` and
``credit_count`` are not authenticated, because a replayed DATA flit goes out
as REPLAY and the header merge rewrites the rest on every send. The sequence
number, the slot tags and the crypto fields never change on replay and are
authenticated. The header blocks of the flits in which the stream is secure
but carries no slot are included, so the MAC of a stream that is secure in
every flit of the epoch covers every header of the epoch.

For an epoch of one flit in which the stream's slots are slots 0 to
``n - 1``, the ciphertext and the tag are exactly those of AES-256-GCM with
the IV, the header block as additional authenticated data and the ``n``
slots as plaintext. A GHASH written from this section can therefore be
checked against any GCM implementation before it is used on longer epochs.

Receive side
------------

The receiver decrypts and authenticates each accepted DATA or REPLAY flit
in sequence order, and writes its entries into the receive buffers as in
`Receive pipeline`_. Entries are committed to the fabric only when their
epoch has checked. An epoch has checked when the MAC of every stream that
carried a secure slot in it has matched, or, for an epoch without one, when
its last flit has been accepted. A checked epoch is released through the
release queue in sequence order, one flit per link clock, and never all at
once, so the receive crossings publish their write pointers as for flits
committed one per link clock and no Gray-coded pointer moves by more than
one in a link clock.

For each secure stream the receiver keeps the active receive key set and the
receive counter. At the first flit of an epoch in which a stream carries a
secure slot, a key-set bit that differs from the active set makes that set
active and restarts the receive counter at 0 (see `Key switch`_). The
receiver keeps the old set valid until every epoch encrypted under it has
checked, and then invalidates it, because the MAC slots of the last epoch
under the old set arrive in a flit that already carries the new key-set
bit.

The keystream pipelines of the receiver may start at the arrival of a flit,
beside the CRC check, because the counter of the next flit to accept is
known. A flit that turns out not to be accepted leaves no crypto state.

Receive buffers and credits
---------------------------

The crypto build has the receive buffers, depth fields and credits of
`Credits`_. The crypto pipelines and the epoch hold add at most 16 + 20 +
``EPOCH`` + 12 link clocks to the credit loop, 56 at the default ``EPOCH``,
in which one channel can fill 105 entries at 15/8 beats per link clock. The
credit report keeps its modulo-256 count, and the release queue keeps its
256 flits. A crypto build trains only with a crypto build (see `Crypto
sideband messages`_).

Keys
----

Each die holds, for each side (transmit and receive) and each stream, two
key sets. A key set is a 256-bit key, a 31-bit fixed field and a key-valid
flag. Software writes a set through ``REG_CRYPT_KEY``, and the write of the
fixed field commits the set: the key and fixed field go to the link domain,
where a sequential key engine expands the round keys and the GHASH key
powers, and the key-valid flag rises when the expansion is done, within 256
link clocks after the commit reaches the link domain. The pipelines read the
expanded keys from registers. A commit into a set whose key-valid flag is
set is refused and records the ``KEY_REFUSED`` cause, so a set in use never
changes under traffic. Keys read back as zero. ``REG_CRYPT_KEYVALID`` shows
every flag.

A key-valid flag clears when the side leaves the set at a key switch, when
both dies invalidate a stream after an integrity failure, at a counter
exchange that reports the partner's transmit set not valid, and at a reset
of the link domain. The transmit counters and every key-valid flag reset
together with the link domain, and only a new commit validates a set again,
so a counter that restarts at 0 never runs again under a key it has
already been used with. Key
sets, flags and counters are in the link domain, so a sideband-domain reset
keeps them. After a reset of the link domain set 0 is the active set of
every stream on both sides, so software loads set 0 of both dies before the
first training.

The block cannot tell a new key from one loaded before. A key loaded twice
starts its counter at 0 again under the same key and repeats counter
blocks, so software must never load a key twice.

The register file hands each commit to the key engine in the link domain as
one transfer with a valid/ready handshake, and holds the transfer until it
is taken. Ready is low from the clock edge that takes a commit until its
expansion is done, so commits are expanded one at a time in the order
written. The flag is checked one link clock after the commit is taken, and a
refused commit holds ready low for that clock only.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Link-domain port
     - Bits
     - Meaning
   * - ``i_wr_valid``
     - 1
     - a commit is offered
   * - ``o_wr_ready``
     - 1
     - the key engine takes the offered commit at this clock edge
   * - ``i_wr_side``
     - 1
     - 0 transmit, 1 receive
   * - ``i_wr_stream``
     - 2
     - stream
   * - ``i_wr_set``
     - 1
     - key set
   * - ``i_wr_key``
     - 256
     - key, key byte ``k`` in bits ``8*k +: 8``
   * - ``i_wr_fixed``
     - 31
     - fixed field
   * - ``o_key_refused``
     - 1
     - pulse of one link clock for a commit or switch request refused at the
       clock edge before, which the register file records as
       ``KEY_REFUSED``

Each set keeps its round keys, its fixed field and H^1 to H^16. Sixteen
powers are kept because a flit gives GHASH its header block and 15 slots in
one link clock. The key engine writes them into the set in the clock edge
that raises its flag, 48 link clocks after the edge that took the commit
(``make test TESTS=crypt_key``), so a set's registers never change while its
flag is set. A transmit set left at a switch is therefore rewritten only
after the 16 link clocks in which the send side still finishes its last
epoch. An invalidation of the set during its expansion drops the commit, and
the set stays invalid until it is committed again.

Key switch
----------

A key switch changes a stream's key under traffic, without losing or holding
a transaction for more than one epoch:

#. Once ``SWITCH_PENDING`` of the stream is clear, software commits the
   new key into the receive set of the partner die that the partner's
   ``REG_CRYPT_KEYVALID`` shows invalid, which is the set that the
   transmitter is not using.
#. Software commits the same key and fixed field into the idle transmit set
   of this die.
#. Software writes 1 to the stream's bit of ``REG_CRYPT_CTRL.SWITCH``.

The transmitter switches at its next epoch boundary on each link stack: the
idle set becomes active, the key-set bit of the stream flips, the counter
restarts at 0, and the set it leaves becomes invalid. A switch request while
the idle transmit set is not valid is ignored and records ``KEY_REFUSED``.
``REG_CRYPT_STATUS.SWITCH_PENDING`` shows a request that has been taken and
not yet carried out on every stack. The receiver follows the key-set bit as
given in `Receive side`_. Its old set reads invalid once the last epoch
under it has checked, and only then can the next switch load it. A stream
that is clear when it switches carries no key-set bit, so the receiver
follows at the first epoch in which the stream is secure again.

The send unit of each stack makes the switch at an epoch boundary while the
key engine shows the stream's switch pending for that stack. A request while
a switch is pending is ignored without a cause, and an integrity failure
keeps a pending switch, so every stack still makes it and the stacks end on
one set. The receive unit of each stack reports to the key engine the
key-set bit it follows, the old set it retires once the last epoch under it
has checked, and each counter exchange, and in the bonded build an exchange
does not invalidate a set that the other stack has active or keeps.

Counter maximum
---------------

The counter value 2^64 - 1 is never used. A stream whose transmit counter
reaches it is held: the packer packs none of its slots, and
``REG_CRYPT_STATUS.CTR_MAX`` and the ``CTR_MAX`` cause are set, until a key
switch restarts the counter. The counters cannot be written. A transmit set
that is not valid holds its stream in the same way, but sets neither
``CTR_MAX`` nor its cause (``REG_CRYPT_KEYVALID`` shows the set). Neither hold
meets the remainder of a straddling beat: a stream one short of its maximum
starts no beat in the last flit of an epoch, a setting change waits for the
remainder (see `Setting changes`_), and under traffic the active transmit set
of a secure stream becomes invalid only at an integrity failure, which resets
the link.

Setting changes
---------------

``REG_CRYPT_CFG`` and ``REG_CRYPT_MATCH`` are shadowed settings captured at
the start of a training. Both dies send their ``SECURE`` field in
``SBM_CRYPT`` and compare it with the partner's.

At link-layer init the settings must be equal, and otherwise the attempt
fails with reason 7 and crypto reason 1. The agreed settings then apply from
the first flit, and the bypass is chosen: with no stream secure the crypto
pipelines are bypassed until the next link-layer init.

At a retrain that keeps the link-layer state, no counter or key set is
compared, because unacknowledged flits are replayed under the counters they
were packed with. When the two ``SECURE`` fields differ, or when the
pipelines are bypassed and the new field makes a stream secure, both dies
keep the last agreed settings (all of ``REG_CRYPT_CFG``, ``EPOCH``
included, and ``REG_CRYPT_MATCH``), and ``REG_CRYPT_STATUS.SET_HELD`` and the
``SET_HELD`` cause are set. Otherwise a changed setting applies from the
first flit packed after the retrain, except when a beat straddles the
retrain. The flit that carries the remainder of that beat is then packed
under the old setting and holds only its MAC slots and the remainder, and the
new setting applies from the flit after it. A remainder therefore always
travels under the setting of its beat's first part, and a stream that the
new setting holds has no remainder to send. Each die sends in ``SBM_CRYPT``
the sequence number of the first flit under the new setting, and flits
replayed after the retrain keep the setting they were packed under. The
sender packs no flit under the new setting until every flit packed before it
has been acknowledged. The receiver applies the new setting when its
expected sequence number E reaches the announced number, at once if it
already has. It therefore holds at most one pending change, because the
next retrain can only come before that point if no flit has been packed
under the new setting since, and then it announces the same number.

A stream made clear stays covered by MAC slots for every epoch in which it
carried a secure slot, and a stream made secure takes its counter at the
first epoch in which it carries a secure slot.

Link reset and counter exchange
-------------------------------

A link reset (the link layer's, which keeps the registers) discards the
epochs in flight with the rest of the link-layer state, and keeps the key
sets, flags and counters. A stream that carried a secure slot in the epoch
that was open at the link reset advances its transmit counter past it,
because that epoch's keystream was sent. In the training that follows, each
die sends, in ``SBM_CTR`` messages, the next transmit counter (past the
open epoch) and the active transmit key set of every stream and link stack,
with that set's key-valid flag. The receiver takes the sender's counter and
set as its receive counter and active receive set, so the sender never
rewinds. When the set differs from the receiver's active set, or the
receiver still keeps its other set for an old epoch, the receiver
invalidates its other set. When the flag is clear, the receiver invalidates
both of its receive sets of the stream, because the partner has lost its
keys.

At link-layer init every secure stream needs a valid active transmit set on
the sender and a valid receive set named by the exchange on the receiver.
Otherwise the attempt fails with reason 7 and crypto reason 2. Keys must
then be loaded on both dies before the link trains again, so after a reset
of the link domain of either die a secure stream stays down until software
loads fresh keys. A state-keeping retrain sends no ``SBM_CTR``.

After an integrity failure, a link-domain reset or the partner's key loss,
software loads the keys of each secure stream in this order:

#. It commits the active transmit set (``REG_CRYPT_STATUS.TX_SET``) on
   both dies. ``REG_CRYPT_KEYVALID`` shows
   each flag rise within 256 link clocks of the commit, and until both sides
   are loaded the attempts fail with crypto reason 2.
#. Once the partner's ``REG_CRYPT_KEYVALID``, read through the remote-access
   window, shows the partner's transmit set valid, it waits until its own
   ``REG_STATUS.STATE`` reads ``TS_SB_UP``, ``TS_CAPS`` or ``TS_FAILED``.
#. It commits the receive set whose number is that of the partner's active
   transmit set.

An ``SBM_CTR`` is taken only within the partner's attempt that sent it, and
the partner's next ``SBM_CTR`` is sent after this die has left its
capabilities exchange, so every ``SBM_CTR`` taken after the third step
reports the partner's set valid. A receive set committed while the
partner's transmit set is not valid is invalidated by the next exchange,
which ``REG_CRYPT_KEYVALID`` shows, and must be committed again.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event at the receiver
     - Outcome
   * - MAC that does not match
     - integrity failure
   * - flit ``s + 12`` does not hold exactly the MAC slots of the epoch
       that ended at flit ``s``, one for each stream that carried a secure
       slot in it, in stream order and with the counter bits of its epoch,
       or a flit holds a MAC slot where no epoch ended 12 flits before
     - integrity failure
   * - key-set bit that names a set whose key-valid flag is clear
     - integrity failure
   * - an epoch of more than 32 DATA flits, or a key-set bit that changes
       inside an epoch
     - integrity failure
   * - transmit counter at 2^64 - 1
     - the stream is held until a key switch (see `Counter maximum`_)
   * - ``SECURE`` differs between the dies at link-layer init
     - the attempt fails with reason 7, crypto reason 1
   * - ``SECURE`` differs at a retrain, or makes a stream secure while the
       pipelines are bypassed
     - the last agreed settings are kept, ``SET_HELD`` is set
   * - a secure stream without a valid key set at link-layer init
     - the attempt fails with reason 7, crypto reason 2
   * - partner without the crypto build
     - every attempt fails with reason 7, crypto reason 3
   * - a flit with a bad CRC
     - dropped and replayed as in `Sequence numbers and replay`_. It never
       reaches the crypto units.

At an integrity failure the entries of the failed epoch and of every later
epoch are never committed. The receiver sets the stream's bit of
``REG_CRYPT_STATUS.INTEGRITY``, counts one in ``REG_CNT_INTEGRITY``, records
the ``INTEGRITY`` cause and invalidates every key set of the stream on both
sides. It then forces a link reset: it discards its link-layer state and
starts training again, and its ``SBM_CAPS`` says fresh, so both dies reset
their link layers in ``TS_AGREE``. Every outstanding transaction is completed once as after any
link loss (see `Link-reset completions`_). In the counter exchange that
follows, the failed stream's ``SBM_CTR`` messages have the failure bit set,
and the partner invalidates every key set of that stream on both sides too.
The link trains again only after software has loaded fresh keys on both
dies. A ciphertext bit flipped on the wire with the CRC recomputed therefore
lets nothing of its epoch reach the fabric.

Crypto sideband messages
------------------------

The crypto build adds two message codes, a reason and a bit of
``SBM_MAP``. Both codes follow
the rules of the training messages: they are taken only with the partner's
current epoch, and a second copy within one attempt is ignored.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Code
     - Value
     - Payload
   * - ``SBM_MAP``
     - 0x12
     - as in `Message codes`_ (and `Bonded sideband messages`_), and [35]
       crypto build. ``SBM_MAP_ECHO`` returns it with the other bits.
   * - ``SBM_CRYPT``
     - 0x18
     - [3:0] the sender's ``SECURE`` field, [4] the sender's pipelines are
       bypassed after this training, [12:5] sequence number of the first flit the sender packs
       under the settings of this training (stack 0), [20:13] the same for stack 1 (zero in
       the x64 build), [47:45] sender's epoch
   * - ``SBM_CTR``
     - 0x19
     - [1:0] stream, [2] link stack, [3] half (0 for counter bits 31:0, 1
       for bits 63:32), [4] active transmit key set, [5] its key-valid flag,
       [6] integrity failure of the stream, [38:7] the counter half, [47:45]
       sender's epoch
   * - ``SBM_FAIL``
     - 0x15
     - as in `Message codes`_, with reason 7 (crypto) in [2:0] and the
       crypto reason in [5:4]: 1 settings differ, 2 no valid key, 3
       partner without the crypto build

A die of a build with ``CRYPTO`` of 0 sends bit 35 of ``SBM_MAP`` as 0,
ignores it and does not answer the two new codes, so a crypto die sends them
only to a partner whose ``SBM_MAP`` has the bit set. In ``TS_AGREE``, once
the partner's ``SBM_MAP`` (and ``SBM_MAP1`` in the bonded build) has
arrived, a crypto die sends ``SBM_CRYPT`` and, when the link layer will be
reset, the ``SBM_CTR`` messages of every stream and
stack, low half first. Before it applies the map it waits, within the wait
for the map, for the partner's ``SBM_CRYPT`` and, with a fresh link layer,
for all of the partner's ``SBM_CTR`` messages, and checks the settings and
the keys. An attempt therefore keeps the 20 waits of `Attempts and
failure`_. A crypto die whose partner's ``SBM_MAP`` has bit 35 clear fails
the attempt there with reason 7 and crypto reason 3, so a crypto die paired
with a die of another build ends each series of attempts in ``TS_FAILED``.

Crypto registers
----------------

The new addresses are not in the map of the other builds.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 52

   * - Address
     - Name
     - Access
     - Content
   * - 0x600
     - ``REG_CRYPT_CFG``
     - RW
     - secure streams, epoch length
   * - 0x604
     - ``REG_CRYPT_MATCH``
     - RW
     - TDEST matchers of streams 2 and 3
   * - 0x608
     - ``REG_CRYPT_CTRL``
     - WO
     - key switch requests, reads 0
   * - 0x60C
     - ``REG_CRYPT_STATUS``
     - RO
     - settings in use, key sets, holds and failures
   * - 0x610
     - ``REG_CRYPT_KEYVALID``
     - RO
     - key-valid flags
   * - 0x614
     - ``REG_CNT_INTEGRITY``
     - RO
     - integrity failures
   * - 0x618
     - ``REG_CNT_EPOCH``
     - RO
     - epochs checked
   * - 0x800 + offset
     - ``REG_CRYPT_KEY``
     - WO
     - key sets, reads 0 (up to 0xBFC)

``REG_CRYPT_KEY`` word ``w`` of side ``d`` (0 transmit, 1 receive), stream
``n`` and set ``s`` is at offset ``0x200*d + 0x80*n + 0x40*s + 4*w``. Words
0 to 7 hold the key, key byte ``4*w + i`` in bits ``8*i +: 8``, with key
byte 0 the first byte of the key as AES-256 takes it. Word 8 holds the
fixed field in bits 30:0, and its write commits the set. Words 9 to 15 are
not in the map.

The register file keeps the written words of every set in the sideband
domain and honours ``PSTRB`` on them as on any register. A write of word 8
queues the set, and queued sets are handed to the key engine one at a time
in the order of their word 8 writes. A set carries its words as they stand
when it is handed on, and its words then clear to zero, so a later commit
of the set loads the words written after that point and zero elsewhere. A
second write of word 8 while the set is still queued joins the queued commit
rather than making a second one. A sideband-domain reset clears the written
words and drops the queued commits, and a link-domain reset drops the commit
that waits for the key engine. The key window cannot be reached by a remote
access: a remote read returns 0 and a remote write has no effect.

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 10 42

   * - Register
     - Field
     - Bits
     - Reset
     - Meaning
   * - ``REG_CRYPT_CFG``
     - ``SECURE``
     - 3:0
     - 0
     - bit ``n`` makes stream ``n`` secure
   * -
     - ``EPOCH``
     - 13:8
     - 8
     - DATA flits per epoch, 1 to 32 (0 acts as 1, above 32 as 32)
   * - ``REG_CRYPT_MATCH``
     - ``VALUE2``
     - 7:0
     - 0xFF
     - TDEST value of matcher 2
   * -
     - ``MASK2``
     - 15:8
     - 0
     - TDEST mask of matcher 2
   * -
     - ``VALUE3``
     - 23:16
     - 0xFF
     - TDEST value of matcher 3
   * -
     - ``MASK3``
     - 31:24
     - 0
     - TDEST mask of matcher 3
   * - ``REG_CRYPT_CTRL``
     - ``SWITCH``
     - 3:0
     - 0
     - write 1 to bit ``n`` to request a transmit key switch of stream ``n``

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 52

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``REG_CRYPT_STATUS``
     - ``SECURE``
     - 3:0
     - agreed setting in use for flits packed now
   * -
     - ``BYPASS``
     - 4
     - crypto pipelines bypassed
   * -
     - ``SET_HELD``
     - 5
     - the last training kept the agreed settings
   * -
     - ``TX_SET``
     - 11:8
     - active transmit key set of each stream (stack 0)
   * -
     - ``RX_SET``
     - 15:12
     - active receive key set of each stream (stack 0)
   * -
     - ``SWITCH_PENDING``
     - 19:16
     - key switch requested and not yet made on every stack
   * -
     - ``CTR_MAX``
     - 23:20
     - stream held at its counter maximum
   * -
     - ``INTEGRITY``
     - 27:24
     - integrity failure of the stream since the link was last active
   * - ``REG_CRYPT_KEYVALID``
     - ``TX_VALID``
     - 7:0
     - bit ``2*n + s``: transmit set ``s`` of stream ``n`` is valid
   * -
     - ``RX_VALID``
     - 15:8
     - bit ``8 + 2*n + s``: receive set ``s`` of stream ``n`` is valid
   * - ``REG_CNT_INTEGRITY``
     - ``COUNT``
     - 31:0
     - integrity failures
   * - ``REG_CNT_EPOCH``
     - ``COUNT``
     - 31:0
     - epochs that checked, stack 0

``REG_CRYPT_CFG`` and ``REG_CRYPT_MATCH`` are shadowed as in `Shadowed
settings`_. ``REG_CRYPT_STATUS``, ``REG_CRYPT_KEYVALID`` and both counters
are mirrored as in `Status`_, and the counters count, saturate and clear as
those of `Counters`_. ``SET_HELD`` clears at the start of each training and
``INTEGRITY`` when the link next enters ``TS_ACTIVE``. ``REG_CNT_LATE``
also counts the flits that are late because their epoch had not checked.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Cause
     - Recorded when
   * - 16
     - ``INTEGRITY``
     - an integrity failure is detected
   * - 17
     - ``SET_HELD``
     - a retrain keeps the last agreed settings
   * - 18
     - ``CTR_MAX``
     - a stream is held at its counter maximum
   * - 19
     - ``KEY_REFUSED``
     - a key commit into a valid set or a switch request without a valid
       idle set is ignored

These bits of ``REG_IRQ_STATUS`` and ``REG_IRQ_ENABLE`` are reserved in the
other builds.

Crypto latency
--------------

The send side adds at most 16 link clocks from the packer to the header
merge, and the receive side at most 20 from the check of a flit to the point
where its epoch may be released. The epoch hold comes on top of that.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Stage
     - Latency
   * - packer to the first word on ``o_phy_tx_data``
     - 5 + 16 link clocks at x64
   * - arrival at the receive check pipeline to the check of a flit
     - 3 + 20 link clocks
   * - last flit of an epoch to the flit with its MAC slots
     - 12 flits, 12 link clocks when nothing holds the packer
   * - check of the last MAC slot of an epoch to the release of its first
       flit
     - included in the 20 link clocks above

In low-latency mode an epoch is released as soon as it checks. At x64, zero
skew, ``EPOCH`` of 1 and a 533 MHz fabric clock, the adapter latency from a
sending fabric port to the receiving fabric port is at most 56 link clocks
each way, the PHY excluded, against a budget of 52: the 16 of `Low-latency
mode`_, 16 on the send side and 20 on the receive side, within which the MAC
slots arrive. With no stream secure
at link-layer init the pipelines are bypassed and the bound is 16.

In deterministic mode each entry still commits at ``OFFSET`` after its
flit's launch, and ``OFFSET`` must cover D, the crypto pipelines and the
epoch hold. For every flit of an epoch whose flits and MAC slots went out
on consecutive flit enables, the commit is on time when ``OFFSET`` is at
least D + 34 + ``EPOCH`` at x64, and D + 45 + 2 x ``EPOCH`` at x32. A flit whose epoch has not checked by its
commit cycle is late: it commits in the link clock after its epoch checks,
and no earlier than a link clock after the flit before it, and counts in
``REG_CNT_LATE``. ``OFFSET_SMALL`` keeps its meaning of `Deterministic
mode`_ and does not include the crypto terms.

Crypto in the bonded build
--------------------------

In the bonded build each link stack has its own epochs, MAC slots, transmit
and receive counters, key-set bits and release queue, and carries its stack
number in the IV, so the two stacks never share a counter block under one
key. The key sets and their flags are shared by both stacks. A key switch
is made on each stack at that stack's next epoch boundary. The transmit set
that is left becomes invalid once both stacks have switched, and the
receive set that is left once the last epoch under it has checked on both
stacks. The counter exchange carries every stream of both stacks, sixteen
``SBM_CTR`` messages in all, and ``SBM_CRYPT`` carries the next sequence
number of both stacks. An integrity failure on either stack resets the link
as a whole. ``REG_CRYPT_STATUS.TX_SET`` and ``RX_SET`` and
``REG_CNT_EPOCH`` report stack 0.

Crypto protocol model
---------------------

A Murphi model, run by ``make model``, checks the epochs, MAC slots, key
switch, setting change at a retrain and counter exchange of one secure
stream on one link stack, one data direction with its ack channel. Every
message that a state does not expect is an error in the model, because it
has no attacker. It checks that no entry is committed before its epoch's
MAC has checked, that the receiver takes the setting, key and counter with
which the sender encrypted each flit, that no counter is used twice under
one key, and that every entry can still be delivered unless software has
run out of keys.

The model has a 2-bit sequence number, a replay buffer of 2 flits, 3
entries with a credit of 2, ``EPOCH`` of 3, MAC slots within 2 sequence
numbers of the epoch's last flit, counter values 0 to 2 with 2 as the
maximum, 3 keys, a forward channel of 2 flits and a reverse channel of 1,
and at most two faults among two retrains that may change the setting, one
link reset and one reset of the sender's link domain. The channels drop
and corrupt flits without bound. Software follows `Key switch`_ and loads
fresh keys on both dies after a reset. Each rule below was first written
otherwise, and the model found the case beside it.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Rule as first written
     - Case found
   * - the receiver applies a changed setting when it accepts the flit with
       the announced sequence number
     - A retrain makes the stream clear with nothing outstanding, flit 0 is
       packed clear, and a second retrain makes it secure again before flit
       0 is accepted. The second announcement replaces the first, and the
       receiver takes the replayed flit 0 as secure.
   * - no drain after a retrain that changes a setting
     - A flit is packed under the first change while the receiver has not
       yet reached the number announced for it, and a second change replaces
       that announcement, so the receiver takes the flit under the wrong
       setting.
   * - an epoch ends early only when the send queues are empty
     - Two entries of an open epoch use up the credit of 2. The epoch never
       ends, so its entries are never committed and no credit returns.
   * - the setting applies from the retrain to every flit, replays included
     - A flit packed clear before a retrain is replayed after a retrain that
       makes the stream secure, and the receiver decrypts it.
   * - the open epoch keeps its counter at a link reset
     - A secure flit is packed, the link resets before its epoch ends, and
       the first epoch after the counter exchange uses the same counter
       under the same key.
   * - the receiver drops its old key set when it follows a switch
     - The MAC slot of the last epoch under the old set arrives in a flit
       of the new set and finds no key.
   * - keys survive a reset of the link domain
     - The sender's counter restarts at 0 under its kept key and repeats a
       counter block.

With every rule as specified the model finds no error in 7,342,194 states
and 45,097,342 rules fired. It leaves out the second data direction,
several streams and the MAC slots of several streams in one flit, stream
classification, cycle timing and the distance of 12 flits (a MAC slot may
go in any flit up to the last allowed one, of which the fixed distance is
one case), the bypass, settings that differ
between the dies, integrity failures and an attacker, the bonded build, and
the credit loop, whose credit the sender reads directly from the receiver.
