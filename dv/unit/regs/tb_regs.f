rtl/rd2d_pkg.sv
rtl/rd2d_crypt_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_cdc_bundle.sv
rtl/rd2d_regs_link.sv
rtl/rd2d_regs_cfg.sv
rtl/rd2d_regs_remote.sv
rtl/rd2d_regs_status.sv
rtl/rd2d_regs_key.sv
rtl/rd2d_regs_crypt.sv
rtl/rd2d_regs.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/tb_regs_dpi.c
