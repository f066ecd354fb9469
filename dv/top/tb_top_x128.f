+define+RD2D_X128
-f dv/top/tb_top.f
