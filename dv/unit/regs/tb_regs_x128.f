+define+TB_REGS_MODULES=2
-f dv/unit/regs/tb_regs.f
