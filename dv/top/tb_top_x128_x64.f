+define+RD2D_X128
+define+RD2D_X128_X64
-f dv/top/tb_top.f
