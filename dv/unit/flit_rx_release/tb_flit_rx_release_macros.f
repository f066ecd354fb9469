+define+RD2D_MACROS
-f dv/unit/flit_rx_release/tb_flit_rx_release.f
-f rtl/rd2d_macros.f
