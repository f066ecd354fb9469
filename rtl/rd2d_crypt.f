rtl/rd2d_pkg.sv
rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_field_pkg.sv
rtl/rd2d_crypt_sbox.sv
rtl/rd2d_crypt_round.sv
rtl/rd2d_crypt_aes.sv
rtl/rd2d_crypt_expand.sv
rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_powers.sv
rtl/rd2d_crypt_key.sv
rtl/rd2d_crypt_ghash.sv
rtl/rd2d_crypt_tx_mac.sv
rtl/rd2d_crypt_tx.sv
rtl/rd2d_crypt_rx_check.sv
rtl/rd2d_crypt_rx.sv
