module rd2d_train_seq_maps
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_load,
    input  logic      [MODULES-1:0][LANES-1:0] i_failed,
    input  logic                               i_scan,
    output logic                               o_scan_done,
    input  logic                               i_force_x32,
    output logic                               o_trains,
    input  logic                               i_rx_set,
    output lane_map_t [MODULES-1:0]            o_rx_map,
    output place_e                             o_rx_place,
    output map_body_t [MODULES-1:0]            o_map_sent,
    input  map_body_t [MODULES-1:0]            i_partner_map,
    output lane_map_t [MODULES-1:0]            o_tx_map,
    output place_e                             o_tx_place,
    output logic                               o_partner_ok,
    input  map_body_t [MODULES-1:0]            i_echo,
    output logic                               o_echo_ok
);

  // Both stacks go where the modules train. With no module, the code returned is
  // never used, because the attempt fails.
  function automatic place_e place_of(input logic [MODULES-1:0] trains);
    place_of = PLACE_SPLIT;
    if (MODULES > 1 && !trains[MODULES-1]) begin
      place_of = PLACE_M0;
    end else if (MODULES > 1 && !trains[0]) begin
      place_of = PLACE_M1;
    end
  endfunction

  // own receive maps
  logic      [MODULES-1:0]            scan_done;
  logic      [MODULES-1:0][LANES-1:0] lane_failed;
  width_e    [MODULES-1:0]            width;
  map_body_t [MODULES-1:0]            payload;
  lane_map_t [MODULES-1:0]            partner_map;
  logic      [MODULES-1:0]            trains;

  for (genvar m = 0; m < MODULES; m++) begin : g_module
    rd2d_train_seq_map u_map (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_load       (i_load),
        .i_failed     (i_failed[m]),
        .i_scan       (i_scan),
        .o_scan_done  (scan_done[m]),
        .o_lane_failed(lane_failed[m]),
        .i_force_x32  (i_force_x32),
        .i_partner_map(i_partner_map[m]),
        .o_width      (width[m]),
        .o_map_payload(payload[m]),
        .o_partner_map(partner_map[m])
    );

    assign trains[m] = (width[m] != WIDTH_NONE);
    assign o_rx_map[m].width = width[m];
    assign o_rx_map[m].failed = (width[m] == WIDTH_X64) ? lane_failed[m] : '0;
  end

  assign o_scan_done = &scan_done;
  assign o_trains = |trains;
  assign o_rx_place = place_of(trains);

  // map bodies as sent, each with the placement of the receive direction
  map_body_t [MODULES-1:0] sent;

  always_comb begin
    sent = payload;
    for (int m = 0; m < MODULES; m++) begin
      sent[m].place = o_rx_place;
    end
    sent[0].crypto = (CRYPTO != 0);
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_set) begin
      o_map_sent <= sent;
    end
  end

  // partner's maps for the transmitter
  logic [MODULES-1:0] partner_trains;

  for (genvar m = 0; m < MODULES; m++) begin : g_partner
    assign partner_trains[m] = (i_partner_map[m].width != WIDTH_NONE);
  end

  assign o_tx_map   = partner_map;
  assign o_tx_place = (MODULES > 1) ? i_partner_map[0].place : PLACE_SPLIT;

  // The x64 build reads no placement. The bonded build takes only a placement that
  // both messages give and that the widths imply.
  always_comb begin
    o_partner_ok = 1'b1;
    if (MODULES > 1) begin
      o_partner_ok = (|partner_trains) && (i_partner_map[0].place == place_of(partner_trains));
      for (int m = 1; m < MODULES; m++) begin
        if (i_partner_map[m].place != i_partner_map[0].place) begin
          o_partner_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    o_echo_ok = 1'b1;
    for (int m = 0; m < MODULES; m++) begin
      if (i_echo[m] != o_map_sent[m]) begin
        o_echo_ok = 1'b0;
      end
    end
  end

endmodule
