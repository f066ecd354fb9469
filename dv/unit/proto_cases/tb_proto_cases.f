rtl/rd2d_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_reset_seen.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/lib/rd2d_ram_1p.sv
rtl/lib/rd2d_ram_2c.sv
rtl/lib/rd2d_async_fifo_rst.sv
rtl/lib/rd2d_async_fifo_ptr.sv
rtl/lib/rd2d_async_fifo.sv
rtl/rd2d_proto_turn.sv
rtl/rd2d_proto_hold.sv
rtl/rd2d_proto_rxb.sv
rtl/rd2d_proto_sub.sv
rtl/rd2d_proto_mgr.sv
rtl/rd2d_proto_stream.sv
rtl/rd2d_proto_txq.sv
rtl/rd2d_proto_stack.sv
rtl/rd2d_proto_deal.sv
rtl/rd2d_proto_merge.sv
rtl/rd2d_proto_held.sv
rtl/rd2d_proto_bond.sv
rtl/rd2d_proto.sv
dv/unit/proto_cases/tb_proto_cases.sv
