rtl/rd2d_pkg.sv
rtl/lib/rd2d_ram_1p.sv
rtl/rd2d_retry.sv
formal/rd2d_retry_sva.sv
dv/unit/retry/tb_retry.sv
