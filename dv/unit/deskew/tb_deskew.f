rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_deskew_lane.sv
rtl/rd2d_deskew.sv
dv/unit/deskew/tb_deskew.sv
