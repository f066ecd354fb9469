+define+TB_CRYPTO
-f dv/unit/flit_rx/tb_flit_rx.f
