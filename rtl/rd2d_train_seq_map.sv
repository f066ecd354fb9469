module rd2d_train_seq_map
  import rd2d_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_load,
    input  logic      [LANES-1:0] i_failed,
    input  logic                  i_scan,
    output logic                  o_scan_done,
    output logic      [LANES-1:0] o_lane_failed,
    input  logic                  i_force_x32,
    input  map_body_t             i_partner_map,
    output width_e                o_width,
    output map_body_t             o_map_payload,
    output lane_map_t             o_partner_map
);

  localparam int unsigned MAX_FAILED = MAP_MAX_FAILED;
  localparam int unsigned FAIL_SLOT_W = $clog2(MAX_FAILED);

  logic [      LANES-1:0]                 lane_failed_r;
  logic [      LANES-1:0]                 lane_scan_r;
  logic [MAP_COUNT_W-1:0]                 fail_count_r;
  logic                                   fail_many_r;
  logic [ MAX_FAILED-1:0][LANE_IDX_W-1:0] fail_index_r;
  logic [ LANE_IDX_W-1:0]                 scan_first;
  logic                                   scan_any;

  // up to four failed lanes are listed, one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_scan_r  <= '0;
      fail_count_r <= '0;
      fail_many_r  <= 1'b0;
    end else if (i_load) begin
      lane_scan_r  <= i_failed;
      fail_count_r <= '0;
      fail_many_r  <= 1'b0;
    end else if (i_scan && scan_any) begin
      if (fail_count_r == MAP_COUNT_W'(MAX_FAILED)) begin
        fail_many_r <= 1'b1;
      end else begin
        fail_count_r            <= fail_count_r + 1'b1;
        lane_scan_r[scan_first] <= 1'b0;
      end
    end
  end

  // lane data, kept off the reset so the load enable stays short
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      lane_failed_r <= i_failed;
    end
    if (!i_load && i_scan && scan_any && fail_count_r != MAP_COUNT_W'(MAX_FAILED)) begin
      fail_index_r[fail_count_r[FAIL_SLOT_W-1:0]] <= scan_first;
    end
  end

  assign o_scan_done   = !scan_any || (fail_count_r == MAP_COUNT_W'(MAX_FAILED));
  assign o_lane_failed = lane_failed_r;

  // width of our own receive direction
  logic half_lo_clean;
  logic half_hi_clean;

  assign half_lo_clean = !(|lane_failed_r[HALF_LANES-1:0]);
  assign half_hi_clean = !(|lane_failed_r[LOG_LANES-1:HALF_LANES]);

  always_comb begin
    if (!fail_many_r && !i_force_x32) begin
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
    o_map_payload.width = o_width;
    if (o_width == WIDTH_X64) begin
      o_map_payload.count = fail_count_r;
      for (int index = 0; index < MAX_FAILED; index++) begin
        if (MAP_COUNT_W'(index) < fail_count_r) begin
          o_map_payload.index[index] = fail_index_r[index];
        end
      end
    end
  end

  // partner's map for our transmitter
  always_comb begin
    o_partner_map.width  = i_partner_map.width;
    o_partner_map.failed = '0;
    for (int index = 0; index < MAX_FAILED; index++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (MAP_COUNT_W'(index) < i_partner_map.count && i_partner_map.index[index] == LANE_IDX_W'(lane)) begin
          o_partner_map.failed[lane] = 1'b1;
        end
      end
    end
  end

  // lowest set lane still to be listed
  always_comb begin
    scan_first = '0;
    scan_any   = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_scan_r[lane]) begin
        scan_first = LANE_IDX_W'(lane);
        scan_any   = 1'b1;
      end
    end
  end

endmodule
