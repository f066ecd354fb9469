+define+TB_REGS_CRYPTO=1
-f dv/unit/regs/tb_regs.f
