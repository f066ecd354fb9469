rtl/rd2d_pkg.sv
rtl/lib/rd2d_sync.sv
rtl/lib/rd2d_reset_seen.sv
rtl/lib/rd2d_ram_2c.sv
rtl/lib/rd2d_async_fifo_rst.sv
rtl/lib/rd2d_async_fifo_ptr.sv
rtl/lib/rd2d_async_fifo.sv
dv/unit/async_fifo/async_fifo_harness.sv
dv/unit/async_fifo/tb_async_fifo.sv
