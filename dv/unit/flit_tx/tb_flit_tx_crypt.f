rtl/rd2d_pkg.sv
rtl/rd2d_crc32.sv
rtl/rd2d_flit_tx_credit.sv
rtl/rd2d_flit_tx_bacc.sv
rtl/rd2d_flit_tx_epoch.sv
rtl/rd2d_flit_tx_pack.sv
rtl/rd2d_flit_tx.sv
dv/unit/flit_tx/tb_flit_tx_crypt.sv
