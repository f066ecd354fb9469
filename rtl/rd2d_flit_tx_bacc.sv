module rd2d_flit_tx_bacc
  import rd2d_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic   [             7:0] i_b_age,
    input  logic   [    CREDIT_W-1:0] i_credit,
    input  logic   [MSG_PER_FLIT-1:0] i_b_valid,
    input  b_rsp_t [MSG_PER_FLIT-1:0] i_b,
    output logic   [             1:0] o_b_pop,
    input  logic                      i_take,
    output logic   [     B_CNT_W-1:0] o_count,
    output logic                      o_nonempty,
    output b_rsp_t [  B_PER_SLOT-1:0] o_rsp,
    output logic                      o_due
);

  localparam int unsigned AGE_W = 9;

  logic   [   B_CNT_W-1:0] count_r;
  b_rsp_t [B_PER_SLOT-1:0] rsp_r;
  logic   [     AGE_W-1:0] age_r;
  logic   [   B_CNT_W-1:0] room;
  logic   [           1:0] intake;

  // intake from the send queue, never past the slot size or the credit, which a packed slot then always holds
  always_comb begin
    logic [CREDIT_W-1:0] spare;
    spare = i_credit - CREDIT_W'(count_r);
    room  = B_CNT_W'(B_PER_SLOT) - count_r;
    if (spare < CREDIT_W'(room)) begin
      room = B_CNT_W'(spare);
    end
  end

  always_comb begin
    intake = '0;
    if (i_rst_n && !i_clear) begin
      if (i_b_valid[1] && room >= B_CNT_W'(2)) begin
        intake = 2'd2;
      end else if (i_b_valid[0] && room != '0) begin
        intake = 2'd1;
      end
    end
  end

  assign o_b_pop = intake;

  // A packed slot takes every response held, so new ones start a fresh slot. The
  // take comes late from the packer, so the next state is formed for both outcomes
  // and the take only selects. A fresh slot holds at most two responses and has no
  // age, so it is never due.
  logic [B_CNT_W-1:0] kept_count;
  logic [  AGE_W-1:0] kept_age;
  logic               kept_due;

  always_comb begin
    kept_count = count_r + B_CNT_W'(intake);
    if (count_r == '0) begin
      kept_age = '0;
    end else if (age_r != '1) begin
      kept_age = age_r + AGE_W'(1);
    end else begin
      kept_age = age_r;
    end
    kept_due = kept_count == B_CNT_W'(B_PER_SLOT) || kept_age > AGE_W'(i_b_age);
  end

  // the due and non-empty flags are kept in registers because they feed the slot positions
  logic due_r;
  logic nonempty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r    <= '0;
      age_r      <= '0;
      due_r      <= 1'b0;
      nonempty_r <= 1'b0;
    end else if (i_take) begin
      count_r    <= B_CNT_W'(intake);
      age_r      <= '0;
      due_r      <= 1'b0;
      nonempty_r <= intake != '0;
    end else begin
      count_r    <= kept_count;
      age_r      <= kept_age;
      due_r      <= kept_due;
      nonempty_r <= kept_count != '0;
    end
  end

  // The responses sit in a ring that is written at its tail whatever the packer takes.
  // A take only moves the batch start to the tail, so the late take reaches a few
  // position flops instead of the enables of every response register.
  typedef logic [B_PER_SLOT-1:0] ring_pos_t;

  function automatic ring_pos_t advance(input ring_pos_t pos, input int unsigned by);
    ring_pos_t moved;
    moved = pos;
    for (int i = 0; i < by; i++) begin
      moved = {moved[B_PER_SLOT-2:0], moved[B_PER_SLOT-1]};
    end
    return moved;
  endfunction

  ring_pos_t start_r;
  ring_pos_t tail_r;
  ring_pos_t tail_second;

  assign tail_second = advance(tail_r, 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      start_r <= ring_pos_t'(1);
      tail_r  <= ring_pos_t'(1);
    end else begin
      if (i_take) begin
        start_r <= tail_r;
      end
      if (intake == 2'd2) begin
        tail_r <= advance(tail_r, 2);
      end else if (intake == 2'd1) begin
        tail_r <= tail_second;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < B_PER_SLOT; j++) begin
      if (intake != '0 && tail_r[j]) begin
        rsp_r[j] <= i_b[0];
      end else if (intake == 2'd2 && tail_second[j]) begin
        rsp_r[j] <= i_b[1];
      end
    end
  end

  assign o_count    = count_r;
  assign o_nonempty = nonempty_r;

  // batch order from the start, unused entries as zero
  always_comb begin
    for (int k = 0; k < B_PER_SLOT; k++) begin
      o_rsp[k] = '0;
      for (int j = 0; j < B_PER_SLOT; j++) begin
        if (start_r[j]) begin
          o_rsp[k] = o_rsp[k] | rsp_r[(j+k)%B_PER_SLOT];
        end
      end
      if (B_CNT_W'(k) >= count_r) begin
        o_rsp[k] = '0;
      end
    end
  end

  assign o_due = due_r;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= B_CNT_W'(B_PER_SLOT));
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid[1] |-> i_b_valid[0]);
  a_credit_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) CREDIT_W'(count_r) <= i_credit);
  a_nonempty_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nonempty_r == (count_r != '0));
  a_ring_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(start_r) && $onehot(tail_r));
  a_ring_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == advance(
      start_r, 32'(count_r)
  ));
  a_take_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_take |-> count_r != '0);
`endif

endmodule
