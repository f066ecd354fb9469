+define+RD2D_MACROS
-f dv/top/tb_top.f
-f rtl/rd2d_macros.f
