rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_field_pkg.sv
rtl/rd2d_crypt_sbox.sv
rtl/rd2d_crypt_round.sv
rtl/rd2d_crypt_aes.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/unit/crypt_aes/tb_crypt_aes.sv
