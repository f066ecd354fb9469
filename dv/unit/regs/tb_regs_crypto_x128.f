+define+TB_REGS_MODULES=2
+define+TB_REGS_CRYPTO=1
-f dv/unit/regs/tb_regs.f
