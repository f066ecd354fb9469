module rd2d_async_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned BANKS = 1,
    parameter int unsigned PORTS = BANKS,
    parameter bit CHASE = 1'b0,
    localparam int unsigned COUNT_W = $clog2(PORTS + 1)
) (
    input  logic                          i_wr_clk,
    input  logic                          i_wr_rst_n,
    input  logic [  PORTS-1:0]            i_wr_push,
    input  logic [  PORTS-1:0][WIDTH-1:0] i_wr_data,
    output logic [  PORTS-1:0]            o_wr_ready,
    input  logic                          i_rd_clk,
    input  logic                          i_rd_rst_n,
    input  logic                          i_rd_rst_n_next,
    output logic [  PORTS-1:0]            o_rd_valid,
    output logic [  PORTS-1:0][WIDTH-1:0] o_rd_data,
    input  logic [COUNT_W-1:0]            i_rd_pop
);

  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned PTR_W = ROW_W + 1;
  localparam int unsigned POPS = 1 << COUNT_W;

  logic wr_up;
  logic wr_clear;
  logic rd_up;
  logic rd_up_next;
  logic rd_clear;
  logic [COUNT_W-1:0] push_count;
  logic wr_open;
  logic [POPS-1:0][PORTS-1:0] rd_valid_ahead;
  logic [PORTS-1:0] rd_valid_r;

  rd2d_async_fifo_rst u_rst (
      .i_a_clk    (i_wr_clk),
      .i_a_rst_n  (i_wr_rst_n),
      .o_a_up     (wr_up),
      .o_a_clear  (wr_clear),
      .i_b_clk    (i_rd_clk),
      .i_b_rst_n  (i_rd_rst_n),
      .o_b_up     (rd_up),
      .o_b_up_next(rd_up_next),
      .o_b_clear  (rd_clear)
  );

  assign wr_open = wr_up && i_wr_rst_n;

  // The valids leave from a register so that the packer has them early in its cycle.
  // Each variant below forms the next valids for every pop value from registers, and the
  // pop and the next reset, which both arrive late, only select and gate them here.
  always_ff @(posedge i_rd_clk) begin
    rd_valid_r <= rd_valid_ahead[i_rd_pop] & {PORTS{i_rd_rst_n_next}};
  end

  assign o_rd_valid = rd_valid_r;

`ifndef SYNTHESIS
  // Either reset can come from a register, so the checks of a side wait until that
  // side has been in reset at a clock edge.
  logic wr_reset_seen;
  logic rd_reset_seen;

  rd2d_reset_seen u_wr_seen (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .o_seen (wr_reset_seen)
  );

  rd2d_reset_seen u_rd_seen (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .o_seen (rd_reset_seen)
  );

  // the valid as it was formed before it had a register
  logic rd_open;
  logic [PORTS-1:0] rd_valid_now;

  assign rd_open = rd_up && i_rd_rst_n;
`endif

  always_comb begin
    push_count = '0;
    for (int k = 0; k < PORTS; k++) begin
      push_count = push_count + COUNT_W'(i_wr_push[k]);
    end
  end

  if (BANKS == PORTS) begin : g_banked
    // Pointers are kept per bank, banks by entry parity, so that no Gray code moves by
    // more than one step per clock. Each read port has a full-depth ram of its own,
    // written with every push and read at the head plus the port number, so that the
    // ram's output register drives the port with no select behind it.
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned STEPS = 2 * PORTS;

    logic [BANKS-1:0][PTR_W-1:0] wr_ptr_r;
    logic [BANKS-1:0][PTR_W-1:0] wr_ptr_nxt;
    logic [BANKS-1:0][PTR_W-1:0] wr_seen_rd;
    logic [BANKS-1:0][PTR_W-1:0] wr_seen_gray;
    logic [BANKS-1:0][PTR_W-1:0] wr_gray_r;
    logic [ADDR_W-1:0] wr_addr_r;
    logic [BANKS-1:0][PTR_W-1:0] rd_ptr_r;
    logic [BANKS-1:0][PTR_W-1:0] rd_ptr_nxt;
    logic [BANKS-1:0][PTR_W-1:0] rd_after_r;
    logic [BANKS-1:0][PTR_W-1:0] rd_seen_wr;
    logic [BANKS-1:0][PTR_W-1:0] rd_seen_gray;
    logic [BANKS-1:0][PTR_W-1:0] rd_seen_gray_next;
    logic [BANKS-1:0] bank_we;
    logic [BANKS-1:0] bank_not_full;
    logic [BANKS-1:0] bank_pop;
    logic wr_sel_r;
    logic rd_sel_r;
    logic [BANKS-1:0][PTR_W-1:0] rd_gray_r;
    logic [BANKS-1:0][PTR_W-1:0] rd_gray_nxt;
    logic [PORTS:0] rd_pop_hot;
    logic [STEPS-1:0][ADDR_W-1:0] rd_addr_r;
    logic [STEPS-1:0][ADDR_W-1:0] rd_addr_nxt;
    logic [POPS-1:0] sel_ahead;
    logic [POPS-1:0][BANKS-1:0] pop_ahead;
    logic [POPS-1:0][BANKS-1:0][PTR_W-1:0] gray_ahead;
    logic [POPS-1:0][BANKS-1:0] avail_ahead;

    // Full is tested on Gray codes, the read pointer one lap behind, so that the
    // Gray-to-binary chain stays off the fabric's ready paths.
    localparam logic [PTR_W-1:0] LAP_GRAY = PTR_W'(BANK_DEPTH) ^ (PTR_W'(BANK_DEPTH) >> 1);

    // write side
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_not_full[b] = wr_gray_r[b] != (wr_seen_gray[b] ^ LAP_GRAY);
        bank_we[b] = 1'b0;
      end
      for (int k = 0; k < PORTS; k++) begin
        o_wr_ready[k] = wr_open;
        for (int j = 0; j <= k; j++) begin
          o_wr_ready[k] = o_wr_ready[k] && bank_not_full[(32'(wr_sel_r)+j)%BANKS];
        end
        if (i_wr_push[k]) begin
          bank_we[(32'(wr_sel_r)+k)%BANKS] = 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        wr_ptr_nxt[b] = wr_ptr_r[b] + PTR_W'(bank_we[b]);
      end
    end

    // Pointers clear through the reset handshake so that the peer never sees them jump.
    always_ff @(posedge i_wr_clk) begin
      if (wr_clear) begin
        wr_ptr_r  <= '0;
        wr_gray_r <= '0;
        wr_addr_r <= '0;
        wr_sel_r  <= 1'b0;
      end else begin
        wr_ptr_r <= wr_ptr_nxt;
        for (int b = 0; b < BANKS; b++) begin
          wr_gray_r[b] <= wr_ptr_nxt[b] ^ (wr_ptr_nxt[b] >> 1);
        end
        wr_addr_r <= wr_addr_r + ADDR_W'(i_wr_push[0]);
        if (BANKS > 1 && push_count[0]) begin
          wr_sel_r <= !wr_sel_r;
        end
      end
    end

    // read side
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_pop[b] = 1'b0;
      end
      for (int k = 0; k < PORTS; k++) begin
        if (32'(i_rd_pop) > k) begin
          bank_pop[(32'(rd_sel_r)+k)%BANKS] = 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        rd_ptr_nxt[b] = rd_ptr_r[b] + PTR_W'(bank_pop[b]);
        rd_gray_nxt[b] = bank_pop[b] ? rd_after_r[b] ^ (rd_after_r[b] >> 1)
            : rd_ptr_r[b] ^ (rd_ptr_r[b] >> 1);
      end
    end

    // The next head bank and read Gray pointers for each pop value repeat the register
    // updates below, clear included, and meet the next synchronized write pointers.
    always_comb begin
      for (int p = 0; p < POPS; p++) begin
        sel_ahead[p] = !rd_clear && (BANKS > 1 && p % 2 == 1 ? !rd_sel_r : rd_sel_r);
        for (int b = 0; b < BANKS; b++) begin
          pop_ahead[p][b] = 1'b0;
        end
        for (int k = 0; k < PORTS; k++) begin
          if (p > k) begin
            pop_ahead[p][(32'(rd_sel_r)+k)%BANKS] = 1'b1;
          end
        end
        for (int b = 0; b < BANKS; b++) begin
          if (rd_clear) begin
            gray_ahead[p][b] = '0;
          end else if (pop_ahead[p][b]) begin
            gray_ahead[p][b] = rd_after_r[b] ^ (rd_after_r[b] >> 1);
          end else begin
            gray_ahead[p][b] = rd_ptr_r[b] ^ (rd_ptr_r[b] >> 1);
          end
          avail_ahead[p][b] = rd_seen_gray_next[b] != gray_ahead[p][b];
        end
        // the last port needs every bank, whichever is at the head
        for (int k = 0; k < PORTS; k++) begin
          rd_valid_ahead[p][k] = rd_up_next;
          for (int j = 0; j <= k; j++) begin
            rd_valid_ahead[p][k] = rd_valid_ahead[p][k] && (k == BANKS - 1 ? avail_ahead[p][j]
                : avail_ahead[p][(32'(sel_ahead[p])+j)%BANKS]);
          end
        end
      end
    end

    // Each ram is read every cycle at its entry after this cycle's pop. rd_addr_r holds
    // the head and the entries behind it, and the pop only selects among these and among
    // sums of the head, which keeps adders off the pop's path to the macros.
    always_comb begin
      // A pop of three never comes (a_rd_pop_range), so each pop bit selects on its own.
      rd_pop_hot[0] = i_rd_pop == '0;
      for (int p = 1; p <= PORTS; p++) begin
        rd_pop_hot[p] = i_rd_pop[p-1];
      end
      for (int i = 0; i < STEPS; i++) begin
        rd_addr_nxt[i] = '0;
        for (int p = 0; p <= PORTS; p++) begin
          rd_addr_nxt[i] = rd_addr_nxt[i]
              | ((rd_addr_r[0] + ADDR_W'(i + p)) & {ADDR_W{rd_pop_hot[p]}});
        end
      end
    end

    // rd_after_r is the pointer one past the head
    always_ff @(posedge i_rd_clk) begin
      if (rd_clear) begin
        rd_ptr_r  <= '0;
        rd_gray_r <= '0;
        for (int b = 0; b < BANKS; b++) begin
          rd_after_r[b] <= PTR_W'(1);
        end
        for (int i = 0; i < STEPS; i++) begin
          rd_addr_r[i] <= ADDR_W'(i);
        end
        rd_sel_r <= 1'b0;
      end else begin
        rd_ptr_r  <= rd_ptr_nxt;
        rd_gray_r <= rd_gray_nxt;
        rd_addr_r <= rd_addr_nxt;
        for (int b = 0; b < BANKS; b++) begin
          rd_after_r[b] <= rd_after_r[b] + PTR_W'(bank_pop[b]);
        end
        if (BANKS > 1 && i_rd_pop[0]) begin
          rd_sel_r <= !rd_sel_r;
        end
      end
    end

    for (genvar k = 0; k < PORTS; k++) begin : g_port
      logic [ADDR_W-1:0] raddr;

      always_comb begin
        raddr = '0;
        for (int p = 0; p <= PORTS; p++) begin
          raddr = raddr | (rd_addr_r[k+p] & {ADDR_W{rd_pop_hot[p]}});
        end
      end

      rd2d_ram_2c #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_wr_clk(i_wr_clk),
          .i_we    (i_wr_push[0]),
          .i_waddr (wr_addr_r),
          .i_wdata (i_wr_data[0]),
          .i_rd_clk(i_rd_clk),
          .i_re    (1'b1),
          .i_raddr (raddr),
          .o_rdata (o_rd_data[k])
      );
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      rd2d_async_fifo_ptr #(
          .PTR_W(PTR_W),
          .CHASE(CHASE)
      ) u_wr_ptr (
          .i_src_clk      (i_wr_clk),
          .i_src_rst_n    (i_wr_rst_n),
          .i_src_clear    (wr_clear),
          .i_src_ptr      (wr_ptr_nxt[b]),
          .i_dst_clk      (i_rd_clk),
          .i_dst_rst_n    (i_rd_rst_n),
          .o_dst_ptr      (rd_seen_wr[b]),
          .o_dst_gray     (rd_seen_gray[b]),
          .o_dst_gray_next(rd_seen_gray_next[b])
      );

      rd2d_async_fifo_ptr #(
          .PTR_W(PTR_W),
          .CHASE(CHASE)
      ) u_rd_ptr (
          .i_src_clk      (i_rd_clk),
          .i_src_rst_n    (i_rd_rst_n),
          .i_src_clear    (rd_clear),
          .i_src_ptr      (rd_ptr_nxt[b]),
          .i_dst_clk      (i_wr_clk),
          .i_dst_rst_n    (i_wr_rst_n),
          .o_dst_ptr      (wr_seen_rd[b]),
          .o_dst_gray     (wr_seen_gray[b]),
          .o_dst_gray_next()
      );
    end

`ifndef SYNTHESIS
    // global entry numbers of the write row and of the head, from the bank pointers
    logic [ADDR_W-1:0] wr_entry;
    logic [ADDR_W-1:0] rd_entry;
    logic [BANKS-1:0] bank_avail;

    // valid from this clock's pointers
    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        bank_avail[b] = rd_seen_gray[b] != rd_gray_r[b];
      end
      for (int k = 0; k < PORTS; k++) begin
        rd_valid_now[k] = rd_open;
        for (int j = 0; j <= k; j++) begin
          rd_valid_now[k] = rd_valid_now[k]
              && (k == BANKS - 1 ? bank_avail[j] : bank_avail[(32'(rd_sel_r)+j)%BANKS]);
        end
      end
    end

    assign wr_entry = ADDR_W'(32'(wr_ptr_r[wr_sel_r][ROW_W-1:0]) * BANKS + 32'(wr_sel_r));
    assign rd_entry = ADDR_W'(32'(rd_ptr_r[rd_sel_r][ROW_W-1:0]) * BANKS + 32'(rd_sel_r));

    a_wr_one_push :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      push_count <= COUNT_W'(1));
    a_wr_addr_entry :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      wr_up |-> wr_addr_r == wr_entry);
    a_rd_pop_range :
    assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
      32'(i_rd_pop) <= PORTS);

    for (genvar b = 0; b < BANKS; b++) begin : g_rd_checks
      a_wr_full_binary :
      assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
        wr_up |-> bank_not_full[b] == (PTR_W'(wr_ptr_r[b] - wr_seen_rd[b]) != PTR_W'(BANK_DEPTH)));
      a_rd_after_step :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> rd_after_r[b] == rd_ptr_r[b] + PTR_W'(1));
      a_rd_gray_copy :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> rd_gray_r[b] == (rd_ptr_r[b] ^ (rd_ptr_r[b] >> 1)));
      a_rd_avail_binary :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> bank_avail[b] == (rd_seen_wr[b] != rd_ptr_r[b]));
    end

    for (genvar i = 0; i < STEPS; i++) begin : g_addr_checks
      a_rd_addr_step :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> rd_addr_r[i] == rd_entry + ADDR_W'(i));
    end
`endif
  end else begin : g_flops
    // Several entries can move per clock here, so the published pointers chase the real ones.
    logic [DEPTH-1:0][WIDTH-1:0] mem;
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] wr_ptr_nxt;
    logic [PTR_W-1:0] wr_seen_rd;
    logic [PTR_W-1:0] wr_seen_gray;
    logic [PTR_W-1:0] wr_gray_r;
    logic [PTR_W-1:0] wr_free;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [PTR_W-1:0] rd_ptr_nxt;
    logic [PTR_W-1:0] rd_seen_wr;
    logic [PTR_W-1:0] rd_seen_gray;
    logic [PTR_W-1:0] rd_seen_gray_next;

    assign wr_free = PTR_W'(DEPTH) - PTR_W'(wr_ptr_r - wr_seen_rd);
    assign wr_ptr_nxt = wr_ptr_r + PTR_W'(push_count);

    // The first port's ready compares Gray codes, full being the read pointer one lap
    // behind, which keeps the Gray-to-binary chain off the fabric's ready paths.
    localparam logic [PTR_W-1:0] LAP_GRAY = PTR_W'(DEPTH) ^ (PTR_W'(DEPTH) >> 1);

    always_comb begin
      o_wr_ready[0] = wr_open && (wr_gray_r != (wr_seen_gray ^ LAP_GRAY));
      for (int k = 1; k < PORTS; k++) begin
        o_wr_ready[k] = wr_open && (32'(wr_free) > k);
      end
    end

    // Free rows at the tail are written every cycle and only the pointer follows the push.
    // The push carries the port's ready and reset, which then reach no row enable.
    always_ff @(posedge i_wr_clk) begin
      for (int k = 0; k < PORTS; k++) begin
        if (wr_up && 32'(wr_free) > k) begin
          mem[ROW_W'(wr_ptr_r+PTR_W'(k))] <= i_wr_data[k];
        end
      end
    end

    always_ff @(posedge i_wr_clk) begin
      if (wr_clear) begin
        wr_ptr_r  <= '0;
        wr_gray_r <= '0;
      end else begin
        wr_ptr_r  <= wr_ptr_nxt;
        wr_gray_r <= wr_ptr_nxt ^ (wr_ptr_nxt >> 1);
      end
    end

    // Each read port keeps its pointer in binary for the rows and in Gray code for the
    // valid, which is then an inequality of two registers with no arithmetic ahead of the
    // packer. The Gray copies are kept apart from the row select, whose fan-out is large.
    localparam int unsigned STEPS = (1 << COUNT_W) + PORTS - 1;

    logic [PORTS-1:0][PTR_W-1:0] rd_at_r;
    logic [PORTS-1:0][PTR_W-1:0] rd_at_nxt;
    logic [PORTS-1:0][PTR_W-1:0] rd_gray_r;
    logic [PORTS-1:0][PTR_W-1:0] rd_gray_nxt;
    logic [STEPS-1:0][PTR_W-1:0] rd_step;
    logic [STEPS-1:0][PTR_W-1:0] rd_step_gray;
    logic [POPS-1:0][PORTS-1:0][PTR_W-1:0] gray_ahead;

    always_comb begin
      for (int i = 0; i < STEPS; i++) begin
        rd_step[i] = rd_at_r[0] + PTR_W'(i);
        rd_step_gray[i] = rd_step[i] ^ (rd_step[i] >> 1);
      end
      for (int k = 0; k < PORTS; k++) begin
        rd_at_nxt[k]   = rd_step[32'(i_rd_pop)+k];
        rd_gray_nxt[k] = rd_step_gray[32'(i_rd_pop)+k];
      end
    end

    assign rd_ptr_r   = rd_at_r[0];
    assign rd_ptr_nxt = rd_at_nxt[0];

    always_comb begin
      for (int k = 0; k < PORTS; k++) begin
        o_rd_data[k] = mem[rd_at_r[k][ROW_W-1:0]];
      end
    end

    // next Gray copies for each pop value, as the registers below take them
    always_comb begin
      for (int p = 0; p < POPS; p++) begin
        for (int k = 0; k < PORTS; k++) begin
          gray_ahead[p][k] = rd_clear ? PTR_W'(k) ^ (PTR_W'(k) >> 1) : rd_step_gray[p+k];
          rd_valid_ahead[p][k] = rd_up_next;
          for (int j = 0; j <= k; j++) begin
            rd_valid_ahead[p][k] = rd_valid_ahead[p][k] && rd_seen_gray_next != gray_ahead[p][j];
          end
        end
      end
    end

    always_ff @(posedge i_rd_clk) begin
      if (rd_clear) begin
        for (int k = 0; k < PORTS; k++) begin
          rd_at_r[k]   <= PTR_W'(k);
          rd_gray_r[k] <= PTR_W'(k) ^ (PTR_W'(k) >> 1);
        end
      end else begin
        rd_at_r   <= rd_at_nxt;
        rd_gray_r <= rd_gray_nxt;
      end
    end

    rd2d_async_fifo_ptr #(
        .PTR_W(PTR_W),
        .CHASE(1'b1)
    ) u_wr_ptr (
        .i_src_clk      (i_wr_clk),
        .i_src_rst_n    (i_wr_rst_n),
        .i_src_clear    (wr_clear),
        .i_src_ptr      (wr_ptr_nxt),
        .i_dst_clk      (i_rd_clk),
        .i_dst_rst_n    (i_rd_rst_n),
        .o_dst_ptr      (rd_seen_wr),
        .o_dst_gray     (rd_seen_gray),
        .o_dst_gray_next(rd_seen_gray_next)
    );

    rd2d_async_fifo_ptr #(
        .PTR_W(PTR_W),
        .CHASE(1'b1)
    ) u_rd_ptr (
        .i_src_clk      (i_rd_clk),
        .i_src_rst_n    (i_rd_rst_n),
        .i_src_clear    (rd_clear),
        .i_src_ptr      (rd_ptr_nxt),
        .i_dst_clk      (i_wr_clk),
        .i_dst_rst_n    (i_wr_rst_n),
        .o_dst_ptr      (wr_seen_rd),
        .o_dst_gray     (wr_seen_gray),
        .o_dst_gray_next()
    );

`ifndef SYNTHESIS
    logic [PTR_W-1:0] rd_count;

    assign rd_count = PTR_W'(rd_seen_wr - rd_ptr_r);

    // valid from this clock's pointers
    always_comb begin
      for (int k = 0; k < PORTS; k++) begin
        rd_valid_now[k] = rd_open;
        for (int j = 0; j <= k; j++) begin
          rd_valid_now[k] = rd_valid_now[k] && rd_seen_gray != rd_gray_r[j];
        end
      end
    end

    a_rd_count_bound :
    assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
      rd_up |-> rd_count <= PTR_W'(DEPTH));
    for (genvar k = 0; k < PORTS; k++) begin : g_rd_checks
      a_rd_at_step :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> rd_at_r[k] == rd_ptr_r + PTR_W'(k));
      a_rd_gray_copy :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> rd_gray_r[k] == (rd_at_r[k] ^ (rd_at_r[k] >> 1)));
      a_rd_valid_count :
      assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
        rd_up |-> o_rd_valid[k] == (rd_open && 32'(rd_count) > k));
    end

    a_wr_count_bound :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      wr_up |-> wr_free <= PTR_W'(DEPTH));
    a_wr_gray_copy :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      wr_up |-> wr_gray_r == (wr_ptr_r ^ (wr_ptr_r >> 1)));
    a_wr_ready_free :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      o_wr_ready[0] == (wr_open && wr_free != '0));
`endif
  end

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert ((BANKS == 1 || BANKS == 2) && (PORTS == BANKS || (BANKS == 1 && CHASE)))
    else $fatal(1, "rd2d_async_fifo: unsupported BANKS, PORTS or CHASE");
    assert (DEPTH % BANKS == 0 && (1 << ROW_W) == BANK_DEPTH)
    else $fatal(1, "rd2d_async_fifo: bank depth must be a power of two");
  end

  for (genvar k = 1; k < PORTS; k++) begin : g_lane_checks
    a_push_in_order :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      i_wr_push[k] |-> i_wr_push[k-1]);
    a_ready_in_order :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      o_wr_ready[k] |-> o_wr_ready[k-1]);
    a_valid_in_order :
    assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
      o_rd_valid[k] |-> o_rd_valid[k-1]);
  end

  // The registered valid follows the pointers from the read side's first reset on. The
  // reset's own next value is checked here as well, because the register relies on it.
  a_rd_valid_now :
  assert property (@(posedge i_rd_clk) rd_reset_seen |-> o_rd_valid == rd_valid_now);
  a_rd_rst_next :
  assert property (@(posedge i_rd_clk) rd_reset_seen |-> i_rd_rst_n == $past(i_rd_rst_n_next));

  for (genvar k = 0; k < PORTS; k++) begin : g_port_checks
    a_push_ready :
    assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_reset_seen)
      i_wr_push[k] |-> o_wr_ready[k]);
    a_pop_valid :
    assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_reset_seen)
      32'(i_rd_pop) > k |-> o_rd_valid[k]);
  end
`endif

endmodule
