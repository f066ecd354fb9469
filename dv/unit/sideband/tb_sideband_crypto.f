+define+RD2D_TB_CRYPTO=1
-f dv/unit/sideband/tb_sideband.f
