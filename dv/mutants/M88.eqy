[gold]
read_slang --top rd2d_flit_rx_release --blackboxed-module rd2d_ram_2c gold/rd2d_pkg.sv gold/lib/rd2d_ram_2c.sv gold/rd2d_flit_rx_release.sv
prep -top rd2d_flit_rx_release
flatten
opt_clean

[gate]
read_slang --top rd2d_flit_rx_release --blackboxed-module rd2d_ram_2c rtl/rd2d_pkg.sv rtl/lib/rd2d_ram_2c.sv rtl/rd2d_flit_rx_release.sv
prep -top rd2d_flit_rx_release
flatten
opt_clean

# The faulty constant is a named net of its own, so it is left out of the name
# match and its partition joins that of the release logic that reads it.
[match *]
gold-nomatch count_due
gate-nomatch count_due

[strategy simple]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 20
timeout 900
