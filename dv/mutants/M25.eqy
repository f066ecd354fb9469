[gold]
read_slang --top rd2d_sideband_engine_view gold/rd2d_pkg.sv gold/rd2d_sideband_engine.sv dv/mutants/rd2d_sideband_engine_view.sv
prep -top rd2d_sideband_engine_view
flatten
opt_clean

[gate]
read_slang --top rd2d_sideband_engine_view rtl/rd2d_pkg.sv rtl/rd2d_sideband_engine.sv dv/mutants/rd2d_sideband_engine_view.sv
prep -top rd2d_sideband_engine_view
flatten
opt_clean

# Ports and registers are matched by name, but for the flag with the faulty reset
# value, the session flag that guards every read of it, and the start flag of the
# view. These stay inside their partitions, which then run from the reset that the
# view applies.
[match *]
nodefault
gold-nomatch *started_r
gold-nomatch *stored_valid_r
gold-nomatch *rx_valid_r
gate-nomatch *started_r
gate-nomatch *stored_valid_r
gate-nomatch *rx_valid_r
gold-match i_*
gold-match o_*
gold-match *_r

[strategy simple]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 20
timeout 900
