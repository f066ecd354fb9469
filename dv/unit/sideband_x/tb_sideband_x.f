rtl/rd2d_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/rd2d_sideband_phy.sv
rtl/rd2d_sideband_engine.sv
rtl/rd2d_sideband.sv
dv/unit/sideband_x/tb_sideband_x.sv
