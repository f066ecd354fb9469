+define+DESKEW_BOND
-f dv/unit/deskew/tb_deskew.f
