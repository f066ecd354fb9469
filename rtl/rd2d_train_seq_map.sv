module rd2d_train_seq_map
  import rd2d_pkg::*;
#(
    parameter int unsigned MAX_FAILED = 4,
    parameter int unsigned IDX_LSB = 5,
    parameter int unsigned MSG_BODY_W = 45
) (
    input  logic      [ LOG_LANES-1:0]                 i_lane_failed,
    input  logic      [     LANES-1:0]                 i_lane_scan,
    input  logic                                       i_fail_many,
    input  logic                                       i_force_x32,
    input  logic      [           2:0]                 i_fail_count,
    input  logic      [MAX_FAILED-1:0][LANE_IDX_W-1:0] i_fail_index,
    input  logic      [MSG_BODY_W-1:0]                 i_partner_map,
    output width_e                                     o_width,
    output logic      [MSG_BODY_W-1:0]                 o_map_payload,
    output lane_map_t                                  o_partner_map,
    output logic      [LANE_IDX_W-1:0]                 o_scan_first,
    output logic                                       o_scan_any
);

  // width of our own receive direction
  logic half_lo_clean;
  logic half_hi_clean;

  assign half_lo_clean = !(|i_lane_failed[HALF_LANES-1:0]);
  assign half_hi_clean = !(|i_lane_failed[LOG_LANES-1:HALF_LANES]);

  always_comb begin
    if (!i_fail_many && !i_force_x32) begin
      o_width = WIDTH_X64;
    end else if (half_lo_clean) begin
      o_width = WIDTH_X32_LO;
    end else if (half_hi_clean) begin
      o_width = WIDTH_X32_HI;
    end else begin
      o_width = WIDTH_NONE;
    end
  end

  // map message body
  always_comb begin
    o_map_payload = '0;
    o_map_payload[1:0] = o_width;
    if (o_width == WIDTH_X64) begin
      o_map_payload[4:2] = i_fail_count;
      for (int index = 0; index < MAX_FAILED; index++) begin
        if (3'(index) < i_fail_count) begin
          o_map_payload[IDX_LSB+index*LANE_IDX_W+:LANE_IDX_W] = i_fail_index[index];
        end
      end
    end
  end

  // partner's map for our transmitter
  always_comb begin
    o_partner_map.width  = width_e'(i_partner_map[1:0]);
    o_partner_map.failed = '0;
    for (int index = 0; index < MAX_FAILED; index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (3'(index) < i_partner_map[4:2]
            && i_partner_map[IDX_LSB+index*LANE_IDX_W+:LANE_IDX_W] == LANE_IDX_W'(lane)) begin
          o_partner_map.failed[lane] = 1'b1;
        end
      end
    end
  end

  // lowest set lane still to be listed
  always_comb begin
    o_scan_first = '0;
    o_scan_any   = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (i_lane_scan[lane]) begin
        o_scan_first = LANE_IDX_W'(lane);
        o_scan_any   = 1'b1;
      end
    end
  end

endmodule
