rtl/rd2d_pkg.sv
rtl/lib/rd2d_ram_2c.sv
rtl/rd2d_flit_rx_release.sv
dv/unit/flit_rx_release/tb_flit_rx_release_crypto.sv
