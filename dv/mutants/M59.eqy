[gold]
read_slang --top rd2d_crypt_expand gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_field_pkg.sv gold/rd2d_crypt_sbox.sv gold/rd2d_crypt_round.sv gold/rd2d_crypt_expand.sv
prep -top rd2d_crypt_expand
flatten
opt_clean

[gate]
read_slang --top rd2d_crypt_expand rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_field_pkg.sv rtl/rd2d_crypt_sbox.sv rtl/rd2d_crypt_round.sv rtl/rd2d_crypt_expand.sv
prep -top rd2d_crypt_expand
flatten
opt_clean

# The fault runs the key-word loop over a fifth word, whose write falls outside
# the round key and is dropped.
[strategy simple]
use sat
depth 1
