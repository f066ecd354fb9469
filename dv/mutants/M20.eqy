[gold]
read_slang --top rd2d_proto_mgr gold/rd2d_pkg.sv gold/rd2d_proto_hold.sv gold/rd2d_proto_mgr.sv
prep -top rd2d_proto_mgr
flatten
opt_clean

[gate]
read_slang --top rd2d_proto_mgr rtl/rd2d_pkg.sv rtl/rd2d_proto_hold.sv rtl/rd2d_proto_mgr.sv
prep -top rd2d_proto_mgr
flatten
opt_clean

[strategy simple]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 20
timeout 900
