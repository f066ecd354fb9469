[gold]
read_slang --top rd2d_proto_bond -G STACKS=2 --blackboxed-module rd2d_proto_stack --blackboxed-module rd2d_proto_merge --blackboxed-module rd2d_proto_held gold/rd2d_pkg.sv gold/rd2d_proto_turn.sv gold/rd2d_proto_deal.sv gold/rd2d_proto_merge.sv gold/rd2d_proto_held.sv gold/lib/rd2d_sync.sv gold/lib/rd2d_cdc_bundle.sv gold/lib/rd2d_reset_seen.sv gold/lib/rd2d_async_fifo_ptr.sv gold/lib/rd2d_async_fifo_rst.sv gold/lib/rd2d_async_fifo.sv gold/lib/rd2d_ram_1p.sv gold/lib/rd2d_ram_2c.sv gold/rd2d_proto_txq.sv gold/rd2d_proto_rxb.sv gold/rd2d_proto_stack.sv gold/rd2d_proto_bond.sv
prep -top rd2d_proto_bond
flatten
opt_clean

[gate]
read_slang --top rd2d_proto_bond -G STACKS=2 --blackboxed-module rd2d_proto_stack --blackboxed-module rd2d_proto_merge --blackboxed-module rd2d_proto_held rtl/rd2d_pkg.sv rtl/rd2d_proto_turn.sv rtl/rd2d_proto_deal.sv rtl/rd2d_proto_merge.sv rtl/rd2d_proto_held.sv rtl/lib/rd2d_sync.sv rtl/lib/rd2d_cdc_bundle.sv rtl/lib/rd2d_reset_seen.sv rtl/lib/rd2d_async_fifo_ptr.sv rtl/lib/rd2d_async_fifo_rst.sv rtl/lib/rd2d_async_fifo.sv rtl/lib/rd2d_ram_1p.sv rtl/lib/rd2d_ram_2c.sv rtl/rd2d_proto_txq.sv rtl/rd2d_proto_rxb.sv rtl/rd2d_proto_stack.sv rtl/rd2d_proto_bond.sv
prep -top rd2d_proto_bond
flatten
opt_clean

# The stacks, the merge turns and the merge-hold count are black boxes, because a fault in the deal turns'
# parameters leaves their sources unchanged. Their ports are compared instead, and each
# wide receive port is taken as one partition to keep the run short.
[collect *]
group o_rx_w
group o_rx_r
group o_rx_s

[strategy simple]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 20
timeout 900
