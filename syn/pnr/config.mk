# one config for every unit, picked by DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= rd2d_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
PROJECT_DIR := $(abspath $(PNR_DIR)/../..)

# netlist from the project's own synthesis
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/$(DESIGN_NAME)/synth/$(DESIGN_NAME).v
export SDC_FILE = $(PROJECT_DIR)/syn/unit.sdc

# memory macros of the RAM wrappers
PNR_MACROS = fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# A halo of 2 um left a 5 um channel between a RAM on the die edge and the
# edge, too narrow for the replay buffer's pins, so the halo is 10 um.
export MACRO_PLACE_HALO = 10 10

# In the protocol units the macro placer spread the macros of one send queue RAM
# over the whole die (x 18 to 393 um in rd2d_proto), and the pop reached their
# read addresses through 262 ps of repeaters, 108.2 ps late at WC. Every macro of
# those units is placed by script instead, each queue beside its own ports. With
# a halo of 10 um the soft blockages round the fixed macros covered the 16 um
# channels that hold the queues' address and output buffers, so their halo is
# 2 um, the distance at which the rows are cut.
ifneq ($(filter rd2d_proto rd2d_proto_x128,$(DESIGN_NICKNAME)),)
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/pnr/proto_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/pnr/proto_pins.tcl
export MACRO_PLACE_HALO = 2 2
endif

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# The crossbar selects between four 2,048-bit flits with few cells, so its
# 16,402 ports set its die, whose edge must reach about 790 um.
ifeq ($(DESIGN_NAME),rd2d_bond_xbar)
export DIE_AREA = 0 0 210 210
export CORE_AREA = 2 2 208 208
# The key unit's outputs carry every key set it holds, so at its reduced size
# its 35,676 ports need a die edge of at least 1,712 um, and at 40% its edge
# was 942 um. Its die is 480 by 480 um, which leaves about a tenth of the
# pin positions free.
else ifeq ($(DESIGN_NICKNAME),rd2d_crypt_key_reduced)
export DIE_AREA = 0 0 480 480
export CORE_AREA = 2 2 478 478
else
export CORE_UTILIZATION ?= 40
endif
# At 40% the router left end-of-line faults between neighbouring pins on M6 of
# rd2d_proto's edges, whose ports fill nearly every track, so its die is larger.
ifeq ($(DESIGN_NAME),rd2d_proto)
export CORE_UTILIZATION = 34
endif
# At 40% the flit transmitter's die edge had 13,660 pin positions for its
# 13,726 ports, so its die is larger.
ifeq ($(DESIGN_NAME),rd2d_flit_tx)
export CORE_UTILIZATION = 36
endif
# With two stacks and its hold repair at 25 ps, 34% left 75 faults on M6 and M5
# where more edge nets met than there were tracks, so its die is larger again.
ifeq ($(DESIGN_NICKNAME),rd2d_proto_x128)
export CORE_UTILIZATION = 28
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# The fabric-facing units have thousands of ports, more than every second
# track of the die edge can hold, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The check handshake runs straight through rd2d_retry to o_chk_accept with
# little of the period, so only the inputs of that unit are buffered, which
# keeps a second port buffer off those paths. Without input buffers its hold
# repair ran past its buffer limit.
ifeq ($(DESIGN_NICKNAME),rd2d_retry)
export BUFFER_PORTS_ARGS = -inputs
endif
# The flit enable of the flit transmitter reaches its MARKER flag output
# through one gate with 186 ps of the period, so its outputs go unbuffered too.
ifeq ($(DESIGN_NICKNAME),rd2d_flit_tx)
export BUFFER_PORTS_ARGS = -inputs
endif

# timing repair
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN = 10
# With 10 ps the two-stack protocol unit ended 0.3 ps short of hold at WC on
# an output (o_txq_w) after detailed routing, though the repair on global-route
# wires had left it 10 ps, so that unit is repaired to 25 ps.
ifeq ($(DESIGN_NICKNAME),rd2d_proto_x128)
export HOLD_SLACK_MARGIN = 25
endif
# With 10 ps the flit transmitter ended 1.1 ps short of hold at BC from an
# input (i_body_slots) to the covered flags, and the bonded deskew unit 1.2 ps
# short from an input (i_rx_data) to a lane's raw register. In both the
# capturing clock arrives 10 to 12 ps after the reference register at BC, so
# they are repaired to 25 ps as well. With its send queues placed by script the
# x64 protocol unit ended 3.4 ps short of hold at BC from an input
# (i_rxb_r_data) to the write data of a receive buffer macro, whose clock
# arrives 10.5 ps after the reference register and which holds for 50 ps, so
# it is repaired to 25 ps too.
ifneq ($(filter rd2d_flit_tx rd2d_deskew_x128 rd2d_proto,$(DESIGN_NICKNAME)),)
export HOLD_SLACK_MARGIN = 25
endif
export TNS_END_PERCENT = 100
# The stock repair after the clock tree is skipped, because it would run
# before the port delays are moved to the tree. The hook repairs instead.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PROJECT_DIR)/syn/pnr/cts_ports.tcl
# With its port delays still on the ideal edge, the tree of rd2d_proto reached
# every macro about 250 ps ahead of the registers, and the pop inputs then
# missed the macro addresses, so the trees of both protocol units are built
# without them.
ifneq ($(filter rd2d_proto rd2d_proto_x128,$(DESIGN_NICKNAME)),)
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/pnr/cts_hide_ports.tcl
endif
