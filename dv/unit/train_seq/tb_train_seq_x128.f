+define+RD2D_TB_MODULES=2
-f dv/unit/train_seq/tb_train_seq.f
