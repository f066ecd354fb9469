rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_gfmul.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/unit/crypt_gfmul/tb_crypt_gfmul.sv
