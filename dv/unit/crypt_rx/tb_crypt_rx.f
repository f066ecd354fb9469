rtl/rd2d_pkg.sv
rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_field_pkg.sv
rtl/rd2d_crypt_sbox.sv
rtl/rd2d_crypt_round.sv
rtl/rd2d_crypt_aes.sv
rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_ghash.sv
rtl/rd2d_crypt_rx_check.sv
rtl/rd2d_crypt_rx.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/unit/crypt_rx/tb_crypt_rx.sv
