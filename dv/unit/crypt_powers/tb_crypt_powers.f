rtl/rd2d_crypt_pkg.sv
rtl/rd2d_crypt_gfmul.sv
rtl/rd2d_crypt_powers.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/unit/crypt_powers/tb_crypt_powers.sv
