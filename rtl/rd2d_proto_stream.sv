module rd2d_proto_stream
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_up,
    input  logic                       i_failed,
    input  logic                       i_active,
    input  crypt_match_t               i_match,
    input  logic                       i_match_valid,
    input  logic                       i_s_axis_tvalid,
    output logic                       o_s_axis_tready,
    input  logic         [ DATA_W-1:0] i_s_axis_tdata,
    input  logic                       i_s_axis_tlast,
    input  logic         [TDEST_W-1:0] i_s_axis_tdest,
    input  logic         [TUSER_W-1:0] i_s_axis_tuser,
    output logic                       o_m_axis_tvalid,
    input  logic                       i_m_axis_tready,
    output logic         [ DATA_W-1:0] o_m_axis_tdata,
    output logic                       o_m_axis_tlast,
    output logic         [TDEST_W-1:0] o_m_axis_tdest,
    output logic         [TUSER_W-1:0] o_m_axis_tuser,
    output logic                       o_tx_push,
    output s_beat_t                    o_tx_beat,
    input  logic                       i_tx_ready,
    input  logic                       i_rx_valid,
    input  s_beat_t                    i_rx_beat,
    output logic                       o_rx_pop,
    output logic         [        1:0] o_drops
);

  localparam logic [CRYPT_STREAM_W-1:0] STREAM_UNMATCHED = CRYPT_STREAM_W'(1);
  localparam logic [CRYPT_STREAM_W-1:0] STREAM_MATCH2 = CRYPT_STREAM_W'(2);
  localparam logic [CRYPT_STREAM_W-1:0] STREAM_MATCH3 = CRYPT_STREAM_W'(3);

  // outbound packet cut at a link loss
  logic out_open_r;
  logic out_cut_r;
  logic out_wait_r;
  logic out_drop;
  logic out_up;
  logic out_take;
  logic out_dropped;
  logic [CRYPT_STREAM_W-1:0] out_stream;

  assign out_drop = out_cut_r || i_failed;

  // No beat is taken before the matchers have crossed after a fabric reset, so that no packet is
  // classified by the reset value of a setting that the link domain has already changed. A new
  // packet also waits from a link loss until the link is active again, as the subordinate port's
  // requests do, because the training after the loss may reset the link layer once more.
  assign out_up = i_up && i_match_valid && (out_open_r || !out_wait_r);
  assign o_s_axis_tready = out_drop || (out_up && i_tx_ready);
  assign o_tx_push = i_s_axis_tvalid && !out_drop && out_up && i_tx_ready;
  assign o_tx_beat = '{
          stream: out_stream,
          last: i_s_axis_tlast,
          user: i_s_axis_tuser,
          dest: i_s_axis_tdest,
          data: i_s_axis_tdata
      };
  assign out_take = i_s_axis_tvalid && o_s_axis_tready;
  assign out_dropped = out_take && out_drop && i_s_axis_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
      out_cut_r  <= 1'b0;
      out_wait_r <= 1'b1;
    end else begin
      if (out_take) begin
        out_open_r <= !i_s_axis_tlast;
      end
      if (out_take && i_s_axis_tlast) begin
        out_cut_r <= 1'b0;
      end else if (!i_up && out_open_r) begin
        out_cut_r <= 1'b1;
      end
      if (!i_up) begin
        out_wait_r <= 1'b1;
      end else if (i_active) begin
        out_wait_r <= 1'b0;
      end
    end
  end

  // every beat of a packet keeps the stream of its first beat, whatever its own tdest
  if (CRYPTO != 0) begin : g_classify
    logic [CRYPT_STREAM_W-1:0] head_stream;
    logic [CRYPT_STREAM_W-1:0] packet_stream_r;

    always_comb begin
      if ((i_s_axis_tdest & i_match.mask2) == i_match.value2) begin
        head_stream = STREAM_MATCH2;
      end else if ((i_s_axis_tdest & i_match.mask3) == i_match.value3) begin
        head_stream = STREAM_MATCH3;
      end else begin
        head_stream = STREAM_UNMATCHED;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        packet_stream_r <= STREAM_UNMATCHED;
      end else if (out_take && !out_open_r) begin
        packet_stream_r <= head_stream;
      end
    end

    assign out_stream = out_open_r ? packet_stream_r : head_stream;
  end else begin : g_no_classify
    // the matchers are left unconnected in this build
    /* verilator lint_off UNUSEDSIGNAL */
    crypt_match_t match_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign match_unused = i_match;
    assign out_stream   = '0;
  end

  // inbound packet sealed at a link loss
  logic in_hold_valid;
  // the receive side leaves the stream field zero
  /* verilator lint_off UNUSEDSIGNAL */
  s_beat_t in_hold_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_open_r;
  logic [TDEST_W-1:0] in_dest_r;
  logic [TUSER_W-1:0] in_user_r;
  logic in_close_r;
  logic in_seal;
  logic in_take;
  logic in_sealed;

  rd2d_proto_hold #(
      .WIDTH($bits(s_beat_t))
  ) u_in_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rx_valid && !in_close_r),
      .i_data (i_rx_beat),
      .o_pop  (o_rx_pop),
      .o_valid(in_hold_valid),
      .o_data (in_hold_beat),
      .i_ready(i_m_axis_tready)
  );

  assign in_seal = in_close_r && in_open_r && !in_hold_valid;
  assign o_m_axis_tvalid = in_hold_valid || in_seal;
  assign o_m_axis_tdata = in_hold_valid ? in_hold_beat.data : '0;
  assign o_m_axis_tlast = in_hold_valid ? in_hold_beat.last : 1'b1;
  assign o_m_axis_tdest = in_hold_valid ? in_hold_beat.dest : in_dest_r;
  assign o_m_axis_tuser = in_hold_valid ? in_hold_beat.user : in_user_r;
  assign in_take = o_m_axis_tvalid && i_m_axis_tready;
  assign in_sealed = in_take && !in_hold_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r  <= 1'b0;
      in_close_r <= 1'b0;
    end else begin
      if (in_take) begin
        in_open_r <= !o_m_axis_tlast;
      end
      if (!i_up) begin
        in_close_r <= 1'b1;
      end else if (!in_open_r && !in_hold_valid) begin
        in_close_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      in_dest_r <= o_m_axis_tdest;
      in_user_r <= o_m_axis_tuser;
    end
  end

  assign o_drops = {in_sealed, out_dropped};

  // assertions
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid && $stable(
      o_m_axis_tlast
  ) && $stable(
      o_m_axis_tdest
  ) && $stable(
      o_m_axis_tuser
  ));
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_push |-> i_tx_ready);
  a_push_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_push |-> (CRYPTO != 0) == (o_tx_beat.stream != '0));
  a_head_after_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_take && !out_open_r && out_wait_r |-> out_drop);
`endif

endmodule
