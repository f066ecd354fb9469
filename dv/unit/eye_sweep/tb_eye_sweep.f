rtl/rd2d_pkg.sv
rtl/rd2d_eye_lane.sv
rtl/rd2d_eye_sweep.sv
dv/unit/eye_sweep/tb_eye_sweep.sv
