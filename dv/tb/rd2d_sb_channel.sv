module rd2d_sb_channel
  import rd2d_pkg::*;
#(
    parameter string NAME = "sb"
) (
    input  logic sb_clk,
    input  logic in_clk,
    input  logic in_data,
    output logic out_clk,
    output logic out_data
);

  // per-frame faults, drawn when the previous frame ends
  int unsigned drop_per_mille = 0;
  int unsigned flip_per_mille = 0;
  int unsigned drop_at_frame = '1;
  bit drop_next = 1'b0;

  int unsigned frames = 0;
  int unsigned dropped = 0;
  int unsigned flipped = 0;
  int unsigned bad_frames = 0;
  int unsigned short_gaps = 0;

  bit drop_frame = 1'b0;
  int flip_bit = -1;
  int unsigned rises;
  int unsigned falls;
  int unsigned idle = 1000;
  logic [SB_FRAME_W-1:0] shift;

  // a faulty partner, which echoes a map other than the one it received
  int unsigned corrupt_echoes = 0;
  int unsigned echoes_corrupted = 0;
  logic [SB_FRAME_W-1:0] echo_mask;
  logic echo_flip;

  // frames as sent, for tests that check the messages
  bit keep_frames = 1'b0;
  logic [SB_FRAME_W-1:0] sent[$];

  // A sender cuts a frame short at a reset of its own. Such a frame is counted, not reported, while its last
  // rising edge falls in the window of sideband clocks that the test sets.
  longint unsigned clocks = 0;
  longint unsigned last_rise_clock = 0;
  longint unsigned cut_from = 1;
  longint unsigned cut_until = 0;
  int unsigned cut_frames = 0;

  // the receiver drops a partial frame after four quiet bit times
  localparam int unsigned END_IDLE = 5 * SB_OVERSAMPLE;
  localparam int unsigned MIN_GAP = 8 * SB_OVERSAMPLE;
  localparam int unsigned PAYLOAD_LSB = 8;
  localparam int unsigned ECHO_FLIP_BIT = PAYLOAD_LSB + 2;

  // frames of a forging partner, sent in the sender's idle time, and the sender's requests held back
  logic [SB_FRAME_W-1:0] inject_queue[$];
  bit hold_requests = 1'b0;
  int unsigned injected = 0;
  int unsigned held = 0;

  bit claim = 1'b0;
  bit injecting = 1'b0;
  logic inject_clk = 1'b0;
  logic inject_data = 1'b0;
  logic [SB_FRAME_W-1:0] inject_frame;
  int inject_bit = 0;
  int inject_phase = 0;
  int inject_gap = 0;
  bit frame_held = 1'b0;
  logic hold;

  // A sender's frame is held whole or passed whole, decided by its first bit (ack) at its first rising edge.
  assign hold = rises == 0 ? claim || injecting || (hold_requests && !in_data) : frame_held;

  assign out_clk = injecting ? inject_clk : in_clk & !drop_frame & !hold;
  assign out_data = injecting ? inject_data :
      (drop_frame || hold) ? 1'b0 : in_data ^ (flip_bit >= 0 && falls == flip_bit) ^ echo_flip;

  function automatic logic [SB_CRC_W-1:0] frame_crc(logic [SB_FRAME_W-1:0] frame);
    logic [SB_CRC_W-1:0] crc = '0;
    for (int i = 0; i < SB_FRAME_W - SB_CRC_W; i++) begin
      logic feedback = crc[SB_CRC_W-1] ^ frame[i];
      crc = {crc[SB_CRC_W-2:0], 1'b0} ^ (feedback ? SB_CRC_POLY : '0);
    end
    return crc;
  endfunction

  function automatic bit echo_request(logic [SB_FRAME_W-1:0] frame);
    return !frame[0] && frame[7:2] == SBM_MAP_ECHO;
  endfunction

  // The echo's failed lane count is flipped, and the CRC with it. The CRC is
  // linear, so the CRC of the flipped bits alone corrects it as the frame passes.
  initial begin
    echo_mask = SB_FRAME_W'(1) << ECHO_FLIP_BIT;
    echo_mask[SB_FRAME_W-1-:SB_CRC_W] = frame_crc(echo_mask);
  end

  assign echo_flip = corrupt_echoes != 0 && falls >= PAYLOAD_LSB && falls < SB_FRAME_W && echo_request(shift) &&
      echo_mask[falls];

  function automatic void draw_faults();
    drop_frame = drop_next || frames + 1 == drop_at_frame || ($urandom % 1000) < drop_per_mille;
    drop_next  = 1'b0;
    flip_bit   = -1;
    if (!drop_frame && ($urandom % 1000) < flip_per_mille) flip_bit = int'($urandom % SB_FRAME_W);
  endfunction

  int unsigned rise_total = 0;
  int unsigned fall_total = 0;
  int unsigned rise_base = 0;
  int unsigned fall_base = 0;
  int unsigned last_rise = 0;

  assign rises = rise_total - rise_base;
  assign falls = fall_total - fall_base;

  always @(posedge in_clk) begin
    if (rises == 0 && idle < MIN_GAP && frames > 0) begin
      short_gaps++;
      tb_top.test_errors++;
      $error("%s: frame gap expected at least 8 idle bit times, seen %0d sideband clocks", NAME, idle);
    end
    if (rises < SB_FRAME_W) shift[rises] <= in_data;
    rise_total <= rise_total + 1;
    last_rise_clock = clocks;
  end

  always @(negedge in_clk) fall_total <= fall_total + 1;

  always @(posedge sb_clk) clocks <= clocks + 1;

  always @(posedge sb_clk) if (rises == 0) frame_held <= claim || injecting || (hold_requests && !in_data);

  // injected frame, one bit every four clocks with the data set while the clock is low
  always @(posedge sb_clk) begin
    if (injecting) begin
      if (inject_bit < SB_FRAME_W) begin
        if (inject_phase == 0) begin
          inject_data <= inject_frame[inject_bit];
          inject_clk  <= 1'b0;
        end else if (inject_phase == 2) inject_clk <= 1'b1;
        if (inject_phase == 3) begin
          inject_phase <= 0;
          inject_bit   <= inject_bit + 1;
        end else inject_phase <= inject_phase + 1;
      end else begin
        inject_clk  <= 1'b0;
        inject_data <= 1'b0;
        if (inject_gap == MIN_GAP) begin
          injecting <= 1'b0;
          claim     <= 1'b0;
          injected  <= injected + 1;
        end
        inject_gap <= inject_gap + 1;
      end
    end else if (claim) begin
      // a frame that the sender started on the claiming edge goes first
      if (rises != 0 && !frame_held) claim <= 1'b0;
      else begin
        inject_frame = inject_queue.pop_front();
        inject_bit   <= 0;
        inject_phase <= 0;
        inject_gap   <= 0;
        injecting    <= 1'b1;
      end
    end else if (inject_queue.size() != 0 && rises == 0 && idle >= MIN_GAP + SB_OVERSAMPLE) claim <= 1'b1;
  end

  // frame end
  always @(posedge sb_clk) begin
    if (rise_total != last_rise) idle <= 0;
    else if (idle < 1000) idle <= idle + 1;
    last_rise <= rise_total;
    if (idle == END_IDLE && rises != 0) begin
      if (rises < SB_FRAME_W && last_rise_clock >= cut_from && last_rise_clock <= cut_until) begin
        cut_frames++;
        $display("%s: frame %0d cut short by its sender after %0d bits", NAME, frames, rises);
      end else if (rises != SB_FRAME_W || shift[SB_FRAME_W-1-:SB_CRC_W] != frame_crc(shift)) begin
        bad_frames++;
        tb_top.test_errors++;
        $error("%s: frame %0d expected 64 bits with a good CRC-8, seen %0d bits, CRC %02h against %02h", NAME, frames,
               rises, shift[SB_FRAME_W-1-:SB_CRC_W], frame_crc(shift));
      end
      if (rises == SB_FRAME_W && keep_frames) sent.push_back(shift);
      if (rises == SB_FRAME_W && echo_request(shift) && corrupt_echoes != 0 && !drop_frame) begin
        corrupt_echoes--;
        echoes_corrupted++;
      end
      if (drop_frame) dropped++;
      if (frame_held) held++;
      if (flip_bit >= 0) flipped++;
      frames <= frames + 1;
      rise_base <= rise_total;
      fall_base <= fall_total;
      draw_faults();
    end
  end

endmodule
