module rd2d_proto_rxb
  import rd2d_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned BANKS = 1,
    parameter int unsigned WRITE_PORTS = MSG_PER_FLIT
) (
    input  logic                                  i_link_clk,
    input  logic                                  i_link_rst_n,
    input  logic [WRITE_PORTS-1:0]                i_we,
    input  logic [WRITE_PORTS-1:0][RXB_PTR_W-2:0] i_addr,
    input  logic [WRITE_PORTS-1:0][    WIDTH-1:0] i_data,
    input  logic [  RXB_PTR_W-1:0]                i_commit,
    output logic [  RXB_PTR_W-1:0]                o_rdptr,
    output logic                                  o_link_open,
    input  logic                                  i_fab_clk,
    input  logic                                  i_fab_rst_n,
    output logic                                  o_valid,
    output logic [      WIDTH-1:0]                o_data,
    input  logic                                  i_ready
);

  localparam int unsigned ENTRY_W = $clog2(DEPTH);
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_PTR_W = ROW_W + 1;

  logic link_up;
  logic link_clear;
  logic fab_up;
  logic fab_clear;
  logic link_open;
  logic fab_open;
  logic [RXB_PTR_W-1:0] commit_target;
  logic [RXB_PTR_W-1:0] commit_last_r;
  logic [RXB_PTR_W-1:0] rd_ptr_r;
  logic [RXB_PTR_W-1:0] rd_ptr_nxt;
  logic [RXB_PTR_W-1:0] rdptr_seen;
  logic pop;

  rd2d_async_fifo_rst u_rst (
      .i_a_clk    (i_link_clk),
      .i_a_rst_n  (i_link_rst_n),
      .o_a_up     (link_up),
      .o_a_clear  (link_clear),
      .i_b_clk    (i_fab_clk),
      .i_b_rst_n  (i_fab_rst_n),
      .o_b_up     (fab_up),
      .o_b_up_next(),
      .o_b_clear  (fab_clear)
  );

  assign link_open   = link_up && i_link_rst_n;
  assign fab_open    = fab_up && i_fab_rst_n;
  assign o_link_open = link_open;

`ifndef SYNTHESIS
  // The link-side reset comes from a register, so the link-side checks wait until it
  // has been low at a clock edge.
  logic link_reset_seen;

  rd2d_reset_seen u_link_seen (
      .i_clk  (i_link_clk),
      .i_rst_n(i_link_rst_n),
      .o_seen (link_reset_seen)
  );
`endif

  // The entry writes are gated by link_up alone, which keeps the reset port off the
  // write decode. A write in the first reset cycle lands on a free entry that is
  // never committed, because the commit target is frozen by link_open.
  logic write_open;

  assign write_open = link_up;

  // commit target, frozen while the link half is held
  assign commit_target = link_open ? i_commit : commit_last_r;

  always_ff @(posedge i_link_clk) begin
    if (link_clear) begin
      commit_last_r <= '0;
    end else begin
      commit_last_r <= commit_target;
    end
  end

  // fabric read count and its way back to the link clock
  assign pop = o_valid && i_ready;
  assign rd_ptr_nxt = rd_ptr_r + RXB_PTR_W'(pop);

  always_ff @(posedge i_fab_clk) begin
    if (fab_clear) begin
      rd_ptr_r <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
    end
  end

  rd2d_async_fifo_ptr #(
      .PTR_W(RXB_PTR_W),
      .CHASE(1'b0)
  ) u_rd_ptr (
      .i_src_clk      (i_fab_clk),
      .i_src_rst_n    (i_fab_rst_n),
      .i_src_clear    (fab_clear),
      .i_src_ptr      (rd_ptr_nxt),
      .i_dst_clk      (i_link_clk),
      .i_dst_rst_n    (i_link_rst_n),
      .o_dst_ptr      (rdptr_seen),
      .o_dst_gray     (),
      .o_dst_gray_next()
  );

  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n || link_clear) begin
      o_rdptr <= '0;
    end else begin
      o_rdptr <= rdptr_seen;
    end
  end

  if (BANKS == 1) begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] mem;
    logic [RXB_PTR_W-1:0] visible;

    always_ff @(posedge i_link_clk) begin
      for (int k = 0; k < WRITE_PORTS; k++) begin
        if (i_we[k] && write_open) begin
          mem[ENTRY_W'(i_addr[k])] <= i_data[k];
        end
      end
    end

    rd2d_async_fifo_ptr #(
        .PTR_W(RXB_PTR_W),
        .CHASE(1'b1)
    ) u_commit_ptr (
        .i_src_clk      (i_link_clk),
        .i_src_rst_n    (i_link_rst_n),
        .i_src_clear    (link_clear),
        .i_src_ptr      (commit_target),
        .i_dst_clk      (i_fab_clk),
        .i_dst_rst_n    (i_fab_rst_n),
        .o_dst_ptr      (visible),
        .o_dst_gray     (),
        .o_dst_gray_next()
    );

    assign o_valid = fab_open && (visible != rd_ptr_r);
    assign o_data  = mem[ENTRY_W'(rd_ptr_r)];
  end else begin : g_banked
    // entry e in bank e[0], row e/2
    logic [BANKS-1:0] bank_we;
    logic [BANKS-1:0][ROW_W-1:0] bank_waddr;
    logic [BANKS-1:0][WIDTH-1:0] bank_wdata;
    logic [BANKS-1:0][WIDTH-1:0] bank_rdata;
    logic [BANKS-1:0][BANK_PTR_W-1:0] bank_commit;
    logic [BANKS-1:0][BANK_PTR_W-1:0] bank_visible;
    logic [BANKS-1:0][BANK_PTR_W-1:0] bank_rd_r;
    logic head;

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_we[b] = 1'b0;
        bank_waddr[b] = '0;
        bank_wdata[b] = i_data[0];
      end
      for (int k = 0; k < WRITE_PORTS; k++) begin
        if (i_we[k] && write_open) begin
          bank_we[i_addr[k][0]] = 1'b1;
          bank_waddr[i_addr[k][0]] = ROW_W'(i_addr[k] >> 1);
          bank_wdata[i_addr[k][0]] = i_data[k];
        end
      end
    end

    assign bank_commit[0] = BANK_PTR_W'((commit_target + 1'b1) >> 1);
    assign bank_commit[1] = BANK_PTR_W'(commit_target >> 1);
    assign head = rd_ptr_r[0];

    always_ff @(posedge i_fab_clk) begin
      if (fab_clear) begin
        bank_rd_r <= '0;
      end else if (pop) begin
        bank_rd_r[head] <= bank_rd_r[head] + 1'b1;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      // Banks are read every cycle at their registered head row. A bank is never the head
      // in the cycle after it was popped, so the ram output is always current.
      rd2d_ram_2c #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_wr_clk(i_link_clk),
          .i_we    (bank_we[b]),
          .i_waddr (bank_waddr[b]),
          .i_wdata (bank_wdata[b]),
          .i_rd_clk(i_fab_clk),
          .i_re    (1'b1),
          .i_raddr (bank_rd_r[b][ROW_W-1:0]),
          .o_rdata (bank_rdata[b])
      );

      rd2d_async_fifo_ptr #(
          .PTR_W(BANK_PTR_W),
          .CHASE(1'b1)
      ) u_commit_ptr (
          .i_src_clk      (i_link_clk),
          .i_src_rst_n    (i_link_rst_n),
          .i_src_clear    (link_clear),
          .i_src_ptr      (bank_commit[b]),
          .i_dst_clk      (i_fab_clk),
          .i_dst_rst_n    (i_fab_rst_n),
          .o_dst_ptr      (bank_visible[b]),
          .o_dst_gray     (),
          .o_dst_gray_next()
      );
    end

    assign o_valid = fab_open && (bank_visible[head] != bank_rd_r[head]);
    assign o_data  = bank_rdata[head];

`ifndef SYNTHESIS
    for (genvar k = 1; k < WRITE_PORTS; k++) begin : g_port_banks
      a_ports_hit_both_banks :
      assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !link_reset_seen)
        i_we[0] && i_we[k] |-> i_addr[0][0] != i_addr[k][0]);
    end
`endif
  end

  // assertions
`ifndef SYNTHESIS
  logic [RXB_PTR_W-1:0] held;

  assign held = RXB_PTR_W'(i_commit - o_rdptr);

  a_credit_bound :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !link_reset_seen)
    link_open && $past(link_open, 4) |-> held <= RXB_PTR_W'(DEPTH));

  for (genvar k = 0; k < WRITE_PORTS; k++) begin : g_write_checks
    logic [ENTRY_W-1:0] offset;

    assign offset = ENTRY_W'(ENTRY_W'(i_addr[k]) - ENTRY_W'(o_rdptr));

    a_write_free_entry :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !link_reset_seen)
      i_we[k] && link_open && held < RXB_PTR_W'(DEPTH) |-> RXB_PTR_W'(offset) >= held);
    a_write_in_range :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !link_reset_seen)
      i_we[k] |-> 32'(i_addr[k]) < DEPTH);
  end

  a_fab_read_in_order :
  assert property (@(posedge i_fab_clk) disable iff (!i_fab_rst_n) pop |-> fab_open);
`endif

endmodule
