rtl/rd2d_pkg.sv
rtl/rd2d_clk_cal.sv
dv/unit/clk_cal/tb_clk_cal.sv
