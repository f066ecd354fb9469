rtl/rd2d_pkg.sv
rtl/rd2d_proto_hold.sv
rtl/rd2d_proto_sub.sv
dv/unit/proto_sub/tb_proto_sub.sv
