# Every register of the two copies of the receiver is compared but the empty-window
# flag and the tap of the release queue, which the view shows from the second and the
# third clock after a reset or a link reset. The queue memory is cut out, and both
# copies read the same data from an input of the view. The data registers that no
# reset sets start from the same value in both copies. Induction over 4 steps.
[options]
mode prove
depth 4
skip 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top rd2d_flit_rx_view --blackboxed-module rd2d_ram_2c gold/rd2d_pkg.sv gold/rd2d_crc32.sv gold/rd2d_flit_rx_unpack.sv gold/rd2d_flit_rx_write.sv gold/lib/rd2d_ram_2c.sv gold/rd2d_flit_rx_release.sv gold/rd2d_flit_rx.sv rd2d_flit_rx_view.sv
prep -top rd2d_flit_rx_view
flatten
delete t:rd2d_ram_2c
expose -input w:u_rx.u_release.ram_rdata
expose -dff w:* w:*.window_empty_r w:*.tap_r %u %x:+[Q,D] %d
rename rd2d_flit_rx_view gold
design -stash gold
read_slang -DSYNTHESIS --top rd2d_flit_rx_view --blackboxed-module rd2d_ram_2c rtl/rd2d_pkg.sv rtl/rd2d_crc32.sv rtl/rd2d_flit_rx_unpack.sv rtl/rd2d_flit_rx_write.sv rtl/lib/rd2d_ram_2c.sv rtl/rd2d_flit_rx_release.sv rtl/rd2d_flit_rx.sv rd2d_flit_rx_view.sv
prep -top rd2d_flit_rx_view
flatten
delete t:rd2d_ram_2c
expose -input w:u_rx.u_release.ram_rdata
expose -dff w:* w:*.window_empty_r w:*.tap_r %u %x:+[Q,D] %d
rename rd2d_flit_rx_view gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold/rd2d_pkg.sv gold/rd2d_pkg.sv
gold/rd2d_crc32.sv gold/rd2d_crc32.sv
gold/rd2d_flit_rx_unpack.sv gold/rd2d_flit_rx_unpack.sv
gold/rd2d_flit_rx_write.sv gold/rd2d_flit_rx_write.sv
gold/lib/rd2d_ram_2c.sv gold/lib/rd2d_ram_2c.sv
gold/rd2d_flit_rx_release.sv gold/rd2d_flit_rx_release.sv
gold/rd2d_flit_rx.sv gold/rd2d_flit_rx.sv
rtl/rd2d_pkg.sv rtl/rd2d_pkg.sv
rtl/rd2d_crc32.sv rtl/rd2d_crc32.sv
rtl/rd2d_flit_rx_unpack.sv rtl/rd2d_flit_rx_unpack.sv
rtl/rd2d_flit_rx_write.sv rtl/rd2d_flit_rx_write.sv
rtl/lib/rd2d_ram_2c.sv rtl/lib/rd2d_ram_2c.sv
rtl/rd2d_flit_rx_release.sv rtl/rd2d_flit_rx_release.sv
rtl/rd2d_flit_rx.sv rtl/rd2d_flit_rx.sv
dv/mutants/rd2d_flit_rx_view.sv
