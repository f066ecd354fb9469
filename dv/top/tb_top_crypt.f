+define+RD2D_CRYPTO
-f rtl/rd2d.f
+incdir+dv/tb
+incdir+dv/top
dv/tb/rd2d_tb_if.sv
dv/tb/rd2d_hs_check.sv
dv/tb/rd2d_sb_channel.sv
dv/tb/rd2d_tb_pkg.sv
dv/tb/rd2d_crypt_ref_pkg.sv
dv/tb/rd2d_crypt_tb_pkg.sv
dv/top/tb_top.sv
