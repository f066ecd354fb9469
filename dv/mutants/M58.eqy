[gold]
read_slang --top rd2d_crypt_round gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_field_pkg.sv gold/rd2d_crypt_sbox.sv gold/rd2d_crypt_round.sv
prep -top rd2d_crypt_round
flatten
opt_clean

[gate]
read_slang --top rd2d_crypt_round rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_field_pkg.sv rtl/rd2d_crypt_sbox.sv rtl/rd2d_crypt_round.sv
prep -top rd2d_crypt_round
flatten
opt_clean

# The fault runs the shift-rows loop over a fifth column, whose writes fall
# outside the state and are dropped.
[strategy simple]
use sat
depth 1
