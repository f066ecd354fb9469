rtl/rd2d_proto_turn.sv
formal/rd2d_bond_turns_stack.sv
formal/rd2d_bond_turns_harness.sv
formal/rd2d_bond_turns_sva.sv
dv/unit/bond_turns/tb_bond_turns.sv
