# The cipher pipelines and the check stage are read as black boxes in both
# copies, because the fault lies outside them and the flattened unit holds
# eight GHASH units and seventeen AES pipelines.
[gold]
read_slang --top rd2d_crypt_rx --blackboxed-module rd2d_crypt_aes --blackboxed-module rd2d_crypt_rx_check gold/rd2d_pkg.sv gold/rd2d_crypt_pkg.sv gold/rd2d_crypt_field_pkg.sv gold/rd2d_crypt_sbox.sv gold/rd2d_crypt_round.sv gold/rd2d_crypt_aes.sv gold/rd2d_crypt_gfmul.sv gold/rd2d_crypt_ghash.sv gold/rd2d_crypt_rx_check.sv gold/rd2d_crypt_rx.sv
prep -top rd2d_crypt_rx
flatten
opt_clean

[gate]
read_slang --top rd2d_crypt_rx --blackboxed-module rd2d_crypt_aes --blackboxed-module rd2d_crypt_rx_check rtl/rd2d_pkg.sv rtl/rd2d_crypt_pkg.sv rtl/rd2d_crypt_field_pkg.sv rtl/rd2d_crypt_sbox.sv rtl/rd2d_crypt_round.sv rtl/rd2d_crypt_aes.sv rtl/rd2d_crypt_gfmul.sv rtl/rd2d_crypt_ghash.sv rtl/rd2d_crypt_rx_check.sv rtl/rd2d_crypt_rx.sv
prep -top rd2d_crypt_rx
flatten
opt_clean

# The fault runs the loop that marks the named stream's slots over a
# sixteenth slot, whose write falls outside the mask and is dropped.
[strategy simple]
use sat
depth 1
