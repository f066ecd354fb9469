rtl/rd2d_pkg.sv
rtl/rd2d_crc32.sv
rtl/rd2d_flit_rx_unpack.sv
rtl/rd2d_flit_rx_write.sv
rtl/lib/rd2d_ram_1p.sv
rtl/lib/rd2d_ram_2c.sv
rtl/rd2d_flit_rx_release.sv
rtl/rd2d_flit_rx.sv
rtl/rd2d_retry.sv
rtl/rd2d_proto_held.sv
dv/unit/flit_rx_lock/tb_flit_rx_lock.sv
