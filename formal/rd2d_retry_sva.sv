module rd2d_retry_sva
  import rd2d_pkg::*;
#(
    parameter int unsigned DEPTH = REPLAY_DEPTH,
    parameter int unsigned SEQ_BITS = SEQ_W,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_flit_en,
    input logic       [        15:0]            i_replay_timer,
    input ll_ctrl_t                             i_ll_ctrl,
    input logic                                 i_pack_valid,
    input logic       [   SLOTS-1:0][TAG_W-1:0] i_pack_tags,
    input flit_body_t                           i_pack_slots,
    input logic                                 o_pack_ready,
    input flit_kind_e                           o_body_kind,
    input logic       [   SEQ_W-1:0]            o_body_seq,
    input logic       [   SLOTS-1:0][TAG_W-1:0] o_body_tags,
    input flit_body_t                           o_body_slots,
    input logic       [   SEQ_W-1:0]            o_hdr_ack,
    input logic                                 i_chk_valid,
    input logic                                 i_chk_crc_ok,
    input flit_kind_e                           i_chk_kind,
    input logic       [   SEQ_W-1:0]            i_chk_seq,
    input logic       [   SEQ_W-1:0]            i_chk_ack,
    input logic                                 i_chk_drop,
    input logic                                 o_chk_accept,
    input logic       [   SEQ_W-1:0]            o_exp_seq,
    input logic                                 o_empty,
    input logic       [SEQ_BITS-1:0]            acked_r,
    input logic       [   CNT_W-1:0]            count_r
);

  localparam logic [SEQ_BITS-1:0] SEQ_LAST = '1;

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [SLOTS*TAG_W+BODY_W-1:0] entry_t;

  logic link_reset;
  logic live;
  logic pack_fire;

  assign link_reset = i_ll_ctrl.link_reset;
  assign live = i_ll_ctrl.active && !link_reset;
  assign pack_fire = i_flit_en && i_pack_valid && o_pack_ready;

  // what was packed under each sequence number, and the numbering of new flits
  entry_t shadow[2**SEQ_BITS];
  seq_t next_r;
  seq_t ack_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || link_reset) begin
      next_r <= '0;
      ack_seen_r <= SEQ_LAST;
    end else begin
      if (pack_fire) begin
        shadow[next_r] <= {i_pack_tags, i_pack_slots};
        next_r <= next_r + 1'b1;
      end
      if (i_chk_valid && i_chk_crc_ok) begin
        ack_seen_r <= seq_t'(i_chk_ack);
      end
    end
  end

  // cycles with flits outstanding and neither ack progress nor a replay
  logic [16:0] stall_r;
  seq_t acked_q;
  logic replay_flit;

  assign replay_flit = i_flit_en && o_body_kind == KIND_REPLAY;

  always_ff @(posedge i_clk) begin
    acked_q <= acked_r;
    if (!i_rst_n || !live || o_empty || acked_r != acked_q || replay_flit) begin
      stall_r <= '0;
    end else begin
      stall_r <= stall_r + 1'b1;
    end
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || link_reset);

  // window
  a_window_depth :
  assert property (count_r <= CNT_W'(DEPTH));
  a_window_matches_packed :
  assert property (CNT_W'(seq_t'(next_r - acked_r - 1'b1)) == count_r);
  a_empty_flag :
  assert property (o_empty == (count_r == '0));
  a_no_pack_when_full :
  assert property (pack_fire |-> count_r < CNT_W'(DEPTH));

  // no entry freed before its ack
  a_free_after_ack :
  assert property (seq_t'(ack_seen_r - acked_r) <= seq_t'(DEPTH));

  // sent flits carry their own number and contents
  a_data_in_order :
  assert property (i_flit_en && o_body_kind == KIND_DATA |->
      seq_t'(o_body_seq) == seq_t'(next_r - 1'b1));
  a_replay_inside_window :
  assert property (i_flit_en && o_body_kind == KIND_REPLAY |->
      seq_t'(next_r - seq_t'(o_body_seq)) >= seq_t'(1) &&
      seq_t'(next_r - seq_t'(o_body_seq)) <= seq_t'(DEPTH));
  a_replay_contents :
  assert property (i_flit_en && o_body_kind == KIND_REPLAY |->
      {o_body_tags, o_body_slots} == shadow[seq_t'(o_body_seq)]);

  // receive order
  a_accept_rule :
  assert property (o_chk_accept |-> i_chk_valid && i_chk_crc_ok && !i_chk_drop &&
      i_chk_kind inside {KIND_DATA, KIND_REPLAY} && i_chk_seq == o_exp_seq);
  a_accept_all_expected :
  assert property (i_chk_valid && i_chk_crc_ok && !i_chk_drop &&
      i_chk_kind inside {KIND_DATA, KIND_REPLAY} && i_chk_seq == o_exp_seq |-> o_chk_accept);
  a_expected_steps :
  assert property ($past(
      i_rst_n && !link_reset
  ) |-> seq_t'(o_exp_seq) == seq_t'(seq_t'($past(
      o_exp_seq
  )) + seq_t'($past(
      o_chk_accept
  ))));
  a_ack_is_expected_minus_one :
  assert property (seq_t'(o_hdr_ack) == seq_t'(o_exp_seq - 1'b1));

  // replay timer bounds the time without progress
  a_progress :
  assert property (i_replay_timer != '0 |-> stall_r <= 17'(i_replay_timer) + 17'd6);

endmodule

bind rd2d_retry rd2d_retry_sva #(
    .DEPTH   (DEPTH),
    .SEQ_BITS(SEQ_BITS),
    .CNT_W   (CNT_W)
) u_retry_sva (.*);
