rtl/rd2d_pkg.sv
rtl/rd2d_crc32.sv
dv/unit/crc32/tb_crc32.sv
