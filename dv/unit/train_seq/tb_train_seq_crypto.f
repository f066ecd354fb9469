+define+RD2D_TB_CRYPTO=1
-f dv/unit/train_seq/tb_train_seq.f
