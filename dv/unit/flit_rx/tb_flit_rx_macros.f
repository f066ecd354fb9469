+define+RD2D_MACROS
-f dv/unit/flit_rx/tb_flit_rx.f
-f rtl/rd2d_macros.f
