`timescale 1ns / 1ps
module tb_async_fifo;

  logic [2:0] done;
  int unsigned pops[3];

  async_fifo_harness #(
      .BANKS(1),
      .PORTS(1),
      .CHASE(1'b0),
      .DEPTH(8),
      .WR_PERIOD(4.0ns),
      .RD_PERIOD(5.3ns),
      .NAME("single")
  ) u_single (
      .o_done(done[0]),
      .o_pops(pops[0])
  );

  async_fifo_harness #(
      .BANKS(2),
      .PORTS(2),
      .CHASE(1'b0),
      .DEPTH(16),
      .WR_PERIOD(5.1ns),
      .RD_PERIOD(3.3ns),
      .NAME("banked")
  ) u_banked (
      .o_done(done[1]),
      .o_pops(pops[1])
  );

  async_fifo_harness #(
      .BANKS(1),
      .PORTS(2),
      .CHASE(1'b1),
      .DEPTH(16),
      .WR_PERIOD(3.7ns),
      .RD_PERIOD(4.9ns),
      .NAME("chase")
  ) u_chase (
      .o_done(done[2]),
      .o_pops(pops[2])
  );

  initial begin
    fork
      begin
        wait (done == 3'b111);
        $display("tb_async_fifo: PASS, %0d + %0d + %0d entries checked", pops[0], pops[1], pops[2]);
        $finish;
      end
      begin
        #2ms;
        $fatal(1, "tb_async_fifo: watchdog");
      end
    join_any
  end

endmodule
