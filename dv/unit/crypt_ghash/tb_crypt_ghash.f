rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_ghash.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/unit/crypt_ghash/tb_crypt_ghash.sv
