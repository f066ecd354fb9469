+define+RD2D_TB_PARTNER_MODULES=1
-f dv/unit/train_seq/tb_train_seq_x128.f
