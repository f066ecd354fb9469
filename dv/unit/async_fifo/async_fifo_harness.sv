module async_fifo_harness #(
    parameter int unsigned BANKS = 1,
    parameter int unsigned PORTS = 1,
    parameter bit CHASE = 1'b0,
    parameter int unsigned DEPTH = 16,
    parameter realtime WR_PERIOD = 4.0ns,
    parameter realtime RD_PERIOD = 5.3ns,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned PUSH_MAX = PORTS,
    parameter string NAME = "fifo"
) (
    output logic o_done,
    output int unsigned o_pops
);

  localparam int unsigned WIDTH = 40;
  localparam int unsigned COUNT_W = $clog2(PORTS + 1);

  typedef struct {
    int unsigned seq;
    bit maybe_lost;
  } item_t;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic rd_rst_n_next = 1'b0;
  logic [PORTS-1:0] wr_push = '0;
  logic [PORTS-1:0][WIDTH-1:0] wr_data = '0;
  logic [PORTS-1:0] wr_ready;
  logic [PORTS-1:0] rd_valid;
  logic [PORTS-1:0][WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] rd_pop = '0;

  item_t queue[$];
  int unsigned next_seq = 0;
  int unsigned pops = 0;
  int unsigned lost = 0;
  bit marking = 1'b0;
  bit wr_cleared = 1'b0;
  bit rd_cleared = 1'b0;
  bit rd_reset_seen = 1'b0;
  bit stop_push = 1'b0;
  bit done = 1'b0;
  int unsigned wr_burst = 0;
  int unsigned rd_burst = 0;
  int unsigned wr_after_reset = 0;
  int unsigned rd_after_reset = 0;
  int unsigned pop_sizes[PORTS+1];
  int unsigned port_checks = 0;

  always #(WR_PERIOD / 2) wr_clk = !wr_clk;
  always #(RD_PERIOD / 2) rd_clk = !rd_clk;

  // The read-side reset comes from a register, as in the design, because the FIFO
  // registers its valids from the reset's next value.
  always @(posedge rd_clk) rd_rst_n <= rd_rst_n_next;

  rd2d_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .BANKS(BANKS),
      .PORTS(PORTS),
      .CHASE(CHASE)
  ) u_dut (
      .i_wr_clk       (wr_clk),
      .i_wr_rst_n     (wr_rst_n),
      .i_wr_push      (wr_push),
      .i_wr_data      (wr_data),
      .o_wr_ready     (wr_ready),
      .i_rd_clk       (rd_clk),
      .i_rd_rst_n     (rd_rst_n),
      .i_rd_rst_n_next(rd_rst_n_next),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .i_rd_pop       (rd_pop)
  );

  function automatic logic [WIDTH-1:0] payload(int unsigned seq);
    return {seq[7:0] ^ 8'hA5, seq};
  endfunction

  // reset windows, observed through the handshake
  always @(posedge wr_clk) begin
    if (u_dut.wr_clear) wr_cleared = 1'b1;
    if (marking && wr_cleared && u_dut.wr_up) marking = 1'b0;
  end

  always @(posedge rd_clk) begin
    if (u_dut.rd_clear) rd_cleared = 1'b1;
  end

  task automatic start_reset_event();
    foreach (queue[i]) queue[i].maybe_lost = 1'b1;
    marking = 1'b1;
    wr_cleared = 1'b0;
    rd_cleared = 1'b0;
  endtask

  // write side, bursts of 0 to PUSH_MAX entries per clock
  always @(negedge wr_clk) begin
    int unsigned want;
    #10ps;
    if (wr_burst == 0) wr_burst = $urandom_range(1, 40) | ($urandom_range(0, 1) << 8);
    wr_burst--;
    want = (wr_burst & 32'h100) ? 0 : $urandom_range(0, PUSH_MAX);
    if ($urandom_range(0, 3) == 0) want = PUSH_MAX;
    if (stop_push) want = 0;
    for (int k = 0; k < PORTS; k++) begin
      wr_push[k] = (k < want) && wr_ready[k];
      wr_data[k] = payload(next_seq + k);
    end
  end

  always @(posedge wr_clk) begin
    if (wr_after_reset == 1) begin
      for (int k = 0; k < PORTS; k++) begin
        if (wr_ready[k]) $error("%s: write side ready in the first cycle after its reset", NAME);
      end
    end
    if (wr_after_reset != 0) wr_after_reset--;
    for (int k = 0; k < PORTS; k++) begin
      if (wr_push[k]) begin
        if (!wr_ready[k] || !wr_rst_n) $error("%s: push without ready", NAME);
        queue.push_back('{seq: next_seq, maybe_lost: marking});
        next_seq++;
      end
    end
  end

  // read side, random pops
  always @(negedge rd_clk) begin
    int unsigned avail;
    int unsigned take;
    #10ps;
    avail = 0;
    for (int k = 0; k < PORTS; k++) avail += rd_valid[k];
    if (rd_burst == 0) rd_burst = $urandom_range(1, 40) | ($urandom_range(0, 1) << 8);
    rd_burst--;
    take = (rd_burst & 32'h100) ? 0 : $urandom_range(0, PORTS);
    if ($urandom_range(0, 2) == 0) take = PORTS;
    if (take > avail) take = avail;
    rd_pop = COUNT_W'(take);
  end

  always @(posedge rd_clk) begin
    if (rd_after_reset == 1) begin
      if (rd_valid != '0) $error("%s: read side valid in the first cycle after its reset", NAME);
    end
    if (rd_after_reset != 0) rd_after_reset--;
    // the valids come from a register, which holds nothing until a clock edge in reset
    if (rd_reset_seen) check_ports();
    if (!rd_rst_n) rd_reset_seen = 1'b1;
    if (rd_rst_n) pop_sizes[rd_pop]++;
    for (int k = 0; k < 32'(rd_pop); k++) begin
      check_pop(rd_data[k]);
    end
  end

  // Every valid port must show the entry that the model holds at its place behind the
  // head. Entries from before a reset may have been dropped, so the head is looked up.
  task automatic check_ports();
    int unsigned seq;
    int head;
    if (!rd_valid[0]) return;
    head = -1;
    for (int k = 0; k < PORTS; k++) begin
      if (!rd_valid[k]) break;
      seq = rd_data[k][31:0];
      if (rd_data[k] != payload(seq)) begin
        $error("%s: corrupted entry %h at port %0d", NAME, rd_data[k], k);
        return;
      end
      if (k == 0) begin
        foreach (queue[i]) begin
          if (queue[i].seq == seq) begin
            head = i;
            break;
          end
        end
        if (head < 0) begin
          $error("%s: port 0 shows entry %0d, which is not in the queue", NAME, seq);
          return;
        end
        for (int i = 0; i < head; i++) begin
          if (!queue[i].maybe_lost)
            $error("%s: port 0 shows entry %0d ahead of entry %0d", NAME, seq, queue[i].seq);
        end
      end else if (head + k >= queue.size() || queue[head+k].seq != seq) begin
        $error("%s: port %0d shows entry %0d behind entry %0d", NAME, k, seq, queue[head].seq);
      end
      port_checks++;
    end
  endtask

  task automatic check_pop(logic [WIDTH-1:0] data);
    int unsigned seq;
    seq = data[31:0];
    if (data != payload(seq)) begin
      $error("%s: corrupted entry %h", NAME, data);
      return;
    end
    while (queue.size() != 0 && queue[0].seq != seq) begin
      if (!queue[0].maybe_lost) $error("%s: entry %0d lost outside a reset", NAME, queue[0].seq);
      void'(queue.pop_front());
      lost++;
    end
    if (queue.size() == 0) begin
      $error("%s: entry %0d popped but never pushed or popped twice", NAME, seq);
      return;
    end
    if (queue[0].maybe_lost && rd_cleared)
      $error("%s: entry %0d from before a reset popped after the read side cleared", NAME, seq);
    void'(queue.pop_front());
    pops++;
  endtask

  // resets of each side alone in mid-traffic
  initial begin
    o_done = 1'b0;
    repeat (5) @(negedge wr_clk);
    wr_rst_n = 1'b1;
    repeat (5) @(negedge rd_clk);
    rd_rst_n_next = 1'b1;
    for (int round = 0; round < 12; round++) begin
      repeat ($urandom_range(CYCLES / 16, CYCLES / 12)) @(negedge wr_clk);
      start_reset_event();
      if (round % 2 == 0) begin
        wr_rst_n = 1'b0;
        repeat ($urandom_range(1, 20)) @(negedge wr_clk);
        wr_rst_n = 1'b1;
        wr_after_reset = 1;
      end else begin
        @(negedge rd_clk);
        rd_rst_n_next = 1'b0;
        repeat ($urandom_range(1, 20)) @(negedge rd_clk);
        rd_rst_n_next = 1'b1;
        @(negedge rd_clk);
        rd_after_reset = 1;
      end
    end
    repeat (CYCLES / 10) @(negedge wr_clk);
    stop_push = 1'b1;
    repeat (200) @(negedge rd_clk);
    foreach (queue[i]) begin
      if (!queue[i].maybe_lost) $error("%s: entry %0d never delivered", NAME, queue[i].seq);
    end
    if (pops < CYCLES / 4) $error("%s: only %0d entries delivered", NAME, pops);
    foreach (pop_sizes[n]) begin
      if (pop_sizes[n] < 100) $error("%s: only %0d pops of %0d entries", NAME, pop_sizes[n], n);
    end
    $display("%s: %0d pushed, %0d popped, %0d lost to resets, %0d port checks", NAME, next_seq,
             pops, lost, port_checks);
    $display("%s: link clocks with pops of 0 to %0d entries: %p", NAME, PORTS, pop_sizes);
    o_pops = pops;
    o_done = 1'b1;
  end

endmodule
