-f dv/gate/rd2d_gate.f
dv/gate/tb_xstart.sv
