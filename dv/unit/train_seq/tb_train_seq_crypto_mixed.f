+define+RD2D_TB_CRYPTO=1
+define+RD2D_TB_PARTNER_CRYPTO=0
-f dv/unit/train_seq/tb_train_seq.f
