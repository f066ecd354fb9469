rtl/rd2d_pkg.sv
rtl/rd2d_crc32.sv
rtl/rd2d_flit_rx_unpack.sv
rtl/rd2d_flit_rx_write.sv
rtl/lib/rd2d_ram_2c.sv
rtl/rd2d_flit_rx_release.sv
rtl/rd2d_flit_rx.sv
dv/unit/flit_rx/tb_flit_rx.sv
