# Unbounded, by induction over 4 steps. Each channel has its own pair of stacks with send
# queues, links and receive buffers of 2 entries each, and 5-bit entry numbers. Over 3 steps
# the induction does not close the progress bound.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top rd2d_bond_turns_props rd2d_proto_turn.sv rd2d_bond_turns_stack.sv rd2d_bond_turns_harness.sv rd2d_bond_turns_props.sv
prep -top rd2d_bond_turns_props

[files]
rtl/rd2d_proto_turn.sv
formal/rd2d_bond_turns_stack.sv
formal/rd2d_bond_turns_harness.sv
formal/rd2d_bond_turns_props.sv
