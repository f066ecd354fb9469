`timescale 1ns / 1ps
module tb_async_fifo;

  logic [3:0] done;
  int unsigned pops[4];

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

  // send queues of W, R and S, one push per fabric clock
  async_fifo_harness #(
      .BANKS(2),
      .PORTS(2),
      .CHASE(1'b0),
      .DEPTH(16),
      .WR_PERIOD(5.1ns),
      .RD_PERIOD(3.3ns),
      .PUSH_MAX(1),
      .NAME("banked")
  ) u_banked (
      .o_done(done[1]),
      .o_pops(pops[1])
  );

  async_fifo_harness #(
      .BANKS(2),
      .PORTS(2),
      .CHASE(1'b0),
      .DEPTH(16),
      .WR_PERIOD(3.1ns),
      .RD_PERIOD(4.7ns),
      .PUSH_MAX(1),
      .NAME("banked_slow_link")
  ) u_banked_slow_link (
      .o_done(done[3]),
      .o_pops(pops[3])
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
        wait (done == 4'b1111);
        $display("tb_async_fifo: PASS, %0d + %0d + %0d + %0d entries checked", pops[0], pops[1],
                 pops[2], pops[3]);
        $finish;
      end
      begin
        #2ms;
        $fatal(1, "tb_async_fifo: watchdog");
      end
    join_any
  end

endmodule
