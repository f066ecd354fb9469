[gold]
read_slang --top rd2d_train_seq_msg gold/rd2d_pkg.sv gold/rd2d_train_seq_msg.sv
prep -top rd2d_train_seq_msg
flatten
opt_clean

[gate]
read_slang --top rd2d_train_seq_msg rtl/rd2d_pkg.sv rtl/rd2d_train_seq_msg.sv
prep -top rd2d_train_seq_msg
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
