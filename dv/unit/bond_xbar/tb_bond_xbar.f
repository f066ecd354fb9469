rtl/rd2d_pkg.sv
rtl/rd2d_seed_pkg.sv
rtl/rd2d_lane_map.sv
rtl/rd2d_bond_xbar.sv
dv/unit/bond_xbar/tb_bond_xbar.sv
