module rd2d_sideband_phy
  import rd2d_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    output logic      o_sb_tx_clk,
    output logic      o_sb_tx_data,
    input  logic      i_sb_rx_clk,
    input  logic      i_sb_rx_data,
    input  logic      i_tx_valid,
    input  sb_frame_t i_tx_frame,
    input  logic      i_tx_abort,
    output logic      o_tx_ready,
    output logic      o_rx_valid,
    output sb_frame_t o_rx_frame
);

  localparam int unsigned BIT_CNT_W = $clog2(SB_FRAME_W);
  localparam int unsigned CRC_BITS = SB_FRAME_W - SB_CRC_W;
  localparam int unsigned GAP_CYCLES = 8 * SB_OVERSAMPLE;
  localparam int unsigned IDLE_CYCLES = 4 * SB_OVERSAMPLE;
  localparam int unsigned GAP_W = $clog2(GAP_CYCLES + 1);
  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);

  function automatic logic [SB_CRC_W-1:0] crc_step(input logic [SB_CRC_W-1:0] crc,
                                                   input logic bit_in);
    logic feedback;
    feedback = crc[SB_CRC_W-1] ^ bit_in;
    crc_step = {crc[SB_CRC_W-2:0], 1'b0} ^ (feedback ? SB_CRC_POLY : '0);
  endfunction

  // transmit
  logic                  tx_busy_r;
  logic [SB_FRAME_W-1:0] tx_shift_r;
  logic [ BIT_CNT_W-1:0] tx_bit_r;
  logic [           1:0] tx_phase_r;
  logic [  SB_CRC_W-1:0] tx_crc_r;
  logic [     GAP_W-1:0] tx_gap_r;
  logic                  tx_clk_r;
  logic                  tx_data_r;
  logic                  tx_bit_now;
  logic                  tx_last_high;

  assign o_tx_ready = !tx_busy_r && (tx_gap_r == '0);
  assign tx_bit_now = (tx_bit_r < BIT_CNT_W'(CRC_BITS)) ? tx_shift_r[0] : tx_crc_r[tx_bit_r[2:0]];

  // a frame is complete once its last rising edge is out
  assign tx_last_high = (tx_bit_r == BIT_CNT_W'(SB_FRAME_W - 1)) && (tx_phase_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_busy_r  <= 1'b0;
      tx_bit_r   <= '0;
      tx_phase_r <= '0;
      tx_crc_r   <= '0;
      tx_gap_r   <= '0;
      tx_clk_r   <= 1'b0;
      tx_data_r  <= 1'b0;
    end else if (!tx_busy_r) begin
      tx_clk_r <= 1'b0;
      if (tx_gap_r != '0) begin
        tx_gap_r <= tx_gap_r - 1'b1;
      end else if (i_tx_valid) begin
        tx_busy_r  <= 1'b1;
        tx_bit_r   <= '0;
        tx_phase_r <= '0;
        tx_crc_r   <= '0;
      end
    end else if (i_tx_abort && !tx_last_high) begin
      // abort, and the partner drops the cut frame after four silent bit times
      tx_busy_r <= 1'b0;
      tx_clk_r  <= 1'b0;
      tx_gap_r  <= GAP_W'(GAP_CYCLES);
    end else begin
      tx_phase_r <= tx_phase_r + 1'b1;
      tx_clk_r   <= tx_phase_r[1];

      // data launches with the falling edge, held for the rising one
      if (tx_phase_r == 2'd0) begin
        tx_data_r <= tx_bit_now;
        if (tx_bit_r < BIT_CNT_W'(CRC_BITS)) begin
          tx_crc_r <= crc_step(tx_crc_r, tx_bit_now);
        end
      end

      if (tx_phase_r == 2'd3) begin
        tx_bit_r <= tx_bit_r + 1'b1;
        if (tx_bit_r == BIT_CNT_W'(SB_FRAME_W - 1)) begin
          tx_busy_r <= 1'b0;
          tx_gap_r  <= GAP_W'(GAP_CYCLES);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!tx_busy_r && tx_gap_r == '0 && i_tx_valid) begin
      tx_shift_r <= i_tx_frame;
    end else if (tx_busy_r && tx_phase_r == 2'd3) begin
      tx_shift_r <= {1'b0, tx_shift_r[SB_FRAME_W-1:1]};
    end
  end

  assign o_sb_tx_clk  = tx_clk_r;
  assign o_sb_tx_data = tx_data_r;

  // receive
  logic                  rx_clk_sync;
  logic                  rx_data_sync;
  logic                  rx_clk_prev_r;
  logic                  rx_edge;
  logic [SB_FRAME_W-2:0] rx_shift_r;
  logic [ BIT_CNT_W-1:0] rx_bit_r;
  logic                  rx_active_r;
  logic [  SB_CRC_W-1:0] rx_crc_r;
  logic [    IDLE_W-1:0] rx_idle_r;
  logic                  rx_valid_r;
  logic [SB_FRAME_W-1:0] rx_frame_r;

  rd2d_sync #(
      .WIDTH(1)
  ) u_rx_clk_sync (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_d     (i_sb_rx_clk),
      .o_q     (rx_clk_sync),
      .o_q_next()
  );

  rd2d_sync #(
      .WIDTH(1)
  ) u_rx_data_sync (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_d     (i_sb_rx_data),
      .o_q     (rx_data_sync),
      .o_q_next()
  );

  assign rx_edge = rx_clk_sync && !rx_clk_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_clk_prev_r <= 1'b0;
      rx_bit_r      <= '0;
      rx_active_r   <= 1'b0;
      rx_crc_r      <= '0;
      rx_idle_r     <= '0;
      rx_valid_r    <= 1'b0;
    end else begin
      rx_clk_prev_r <= rx_clk_sync;
      rx_valid_r    <= 1'b0;

      if (rx_edge) begin
        rx_idle_r   <= '0;
        rx_active_r <= 1'b1;
        rx_bit_r    <= rx_bit_r + 1'b1;
        if (rx_bit_r < BIT_CNT_W'(CRC_BITS)) begin
          rx_crc_r <= crc_step(rx_crc_r, rx_data_sync);
        end
        if (rx_bit_r == BIT_CNT_W'(SB_FRAME_W - 1)) begin
          rx_active_r <= 1'b0;
          rx_crc_r    <= '0;
          rx_valid_r  <= ({rx_data_sync, rx_shift_r[SB_FRAME_W-2:CRC_BITS]} == rx_crc_r);
        end
      end else if (rx_active_r) begin
        rx_idle_r <= rx_idle_r + 1'b1;

        // a frame cut short is dropped after four silent bit times
        if (rx_idle_r == IDLE_W'(IDLE_CYCLES - 1)) begin
          rx_active_r <= 1'b0;
          rx_bit_r    <= '0;
          rx_crc_r    <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_edge) begin
      rx_shift_r <= {rx_data_sync, rx_shift_r[SB_FRAME_W-2:1]};
    end
    if (rx_edge && rx_bit_r == BIT_CNT_W'(SB_FRAME_W - 1)) begin
      rx_frame_r <= {rx_data_sync, rx_shift_r};
    end
  end

  assign o_rx_valid = rx_valid_r;
  assign o_rx_frame = rx_frame_r;

  // assertions
`ifndef SYNTHESIS
  a_tx_frame_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_busy_r |-> !(o_tx_ready));
  a_tx_clk_low_in_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_gap_r != '0 && tx_gap_r != GAP_W'(GAP_CYCLES) |-> !tx_clk_r);
  a_tx_abort_cuts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_busy_r && i_tx_abort && !tx_last_high |=> !tx_busy_r && !tx_clk_r && !o_tx_ready);
  a_tx_abort_last_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_busy_r && tx_last_high |=> !tx_busy_r && tx_clk_r);
  a_rx_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rx_active_r |-> rx_bit_r == '0);
`endif

endmodule
