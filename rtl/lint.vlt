`verilator_config

// every unit imports the whole package and uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_seed_pkg.sv"

// the sequencer uses the rate, width and training fields of its own copy
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd2d_top.sv" -match "*Bits of signal are not used: 'cfg'*"

// the key engine's keep flags and the receive counters are read only by the unit tests
lint_off -rule PINCONNECTEMPTY -file "*rtl/rd2d_top.sv" -match "*'o_rx_keep'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rd2d_top.sv" -match "*'o_rx_ctr'*"

// the reserved bits of a map body are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd2d_train_seq_map.sv" -match "*'i_partner_map'*"

// only the send queues read the synchronized Gray pointer, and only their valid registers
// the next values of the pointer and of the up flag
lint_off -rule PINCONNECTEMPTY -file "*rtl/lib/rd2d_async_fifo.sv" -match "*'o_dst_gray'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lib/rd2d_async_fifo.sv" -match "*'o_dst_gray_next'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rd2d_proto_rxb.sv" -match "*'o_dst_gray'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rd2d_proto_rxb.sv" -match "*'o_dst_gray_next'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rd2d_proto_rxb.sv" -match "*'o_b_up_next'*"

// a synchronizer's stage before the last is read only where a valid is registered ahead
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'o_q_next'*"

// each crypto unit uses part of the crypto packages
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_crypt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rd2d_crypt_field_pkg.sv"

// the cipher's valid checks look back over the whole pipeline, in simulation only
lint_off -rule TICKCOUNT -file "*rtl/rd2d_crypt_aes.sv"

// the key engine takes the set and flags of a counter exchange, the receive side only its counter
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd2d_crypt_rx.sv" -match "*'i_exchange'*"

// the send queues take one push per fabric clock, so their rams store the first port's data
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/rd2d_async_fifo.sv" -match "*'i_wr_data'*"
