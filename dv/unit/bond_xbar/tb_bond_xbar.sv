module tb_bond_xbar;
  import rd2d_pkg::*;

  localparam int unsigned DIES = 2;
  localparam int unsigned MODULES = 2;
  localparam int unsigned STACKS = 2;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned MAX_DELAY = 4;
  localparam int unsigned MAP_SETTLE = 5;
  localparam int unsigned TRAFFIC_CYCLES = 400;
  localparam int unsigned RANDOM_PHASES = 16;
  localparam int unsigned RESET_ROUNDS = 8;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned FLIT_WORDS = FLIT_W / WORD_W;
  localparam logic [7:0] MAGIC = 8'hB0;

  // a flit enable reaches the partner's stack this many clocks later over lanes without delay
  localparam int unsigned RETURN_CYCLES = 2;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // two dies, each with two lane maps and the crossbar
  tx_mode_e                                                 tx_mode           [DIES];
  lane_map_t                                                tx_map            [DIES] [MODULES];
  place_e                                                   tx_place          [DIES];
  logic      [DIES-1:0][MODULES-1:0]                        mod_tx_flit_en;
  logic      [DIES-1:0][MODULES-1:0]                        mod_tx_slot;
  flit_t     [DIES-1:0][MODULES-1:0]                        mod_tx_flit;
  logic      [DIES-1:0][MODULES-1:0][LANES-1:0][WORD_W-1:0] phy_tx_data;
  logic      [DIES-1:0][MODULES-1:0][LANES-1:0][WORD_W-1:0] rx_word;
  logic      [DIES-1:0][ SLIP_W-1:0]                        rx_phase;
  logic      [DIES-1:0][MODULES-1:0]                        mod_rx_flit_valid;
  logic      [DIES-1:0][MODULES-1:0]                        mod_rx_slot;
  flit_t     [DIES-1:0][MODULES-1:0]                        mod_rx_flit;
  logic      [DIES-1:0][ STACKS-1:0]                        stk_flit_en;
  flit_t     [DIES-1:0][ STACKS-1:0]                        stk_tx_flit;
  logic      [DIES-1:0][ STACKS-1:0]                        stk_rx_flit_valid;
  flit_t     [DIES-1:0][ STACKS-1:0]                        stk_rx_flit;

  for (genvar d = 0; d < DIES; d++) begin : g_die
    for (genvar m = 0; m < MODULES; m++) begin : g_module
      /* verilator lint_off PINCONNECTEMPTY */
      rd2d_lane_map u_lane_map (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_tx_mode      (tx_mode[d]),
          .i_tx_map       (tx_map[d][m]),
          .i_tx_flit      (mod_tx_flit[d][m]),
          .o_tx_flit_en   (mod_tx_flit_en[d][m]),
          .o_tx_slot      (mod_tx_slot[d][m]),
          .o_phy_tx_data  (phy_tx_data[d][m]),
          .o_phy_tx_track (),
          .i_rx_map       (tx_map[1-d][m]),
          .i_rx_word      (rx_word[d][m]),
          .i_rx_phase     (rx_phase[d]),
          .o_rx_flit_valid(mod_rx_flit_valid[d][m]),
          .o_rx_slot      (mod_rx_slot[d][m]),
          .o_rx_flit      (mod_rx_flit[d][m])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end

    rd2d_bond_xbar u_xbar (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_tx_place         (tx_place[d]),
        .i_rx_place         (tx_place[1-d]),
        .i_mod_tx_flit_en   (mod_tx_flit_en[d]),
        .i_mod_tx_slot      (mod_tx_slot[d]),
        .o_mod_tx_flit      (mod_tx_flit[d]),
        .i_mod_rx_flit_valid(mod_rx_flit_valid[d]),
        .i_mod_rx_slot      (mod_rx_slot[d]),
        .i_mod_rx_flit      (mod_rx_flit[d]),
        .o_stk_flit_en      (stk_flit_en[d]),
        .i_stk_tx_flit      (stk_tx_flit[d]),
        .o_stk_rx_flit_valid(stk_rx_flit_valid[d]),
        .o_stk_rx_flit      (stk_rx_flit[d])
    );
  end

  // a third crossbar on driven ports, for the routing around its own reset
  logic                 check_rst_n;
  place_e               check_tx_place;
  place_e               check_rx_place;
  logic   [MODULES-1:0] check_mod_tx_flit_en;
  logic   [MODULES-1:0] check_mod_tx_slot;
  flit_t  [MODULES-1:0] check_mod_tx_flit;
  logic   [MODULES-1:0] check_mod_rx_flit_valid;
  logic   [MODULES-1:0] check_mod_rx_slot;
  flit_t  [MODULES-1:0] check_mod_rx_flit;
  logic   [ STACKS-1:0] check_stk_flit_en;
  flit_t  [ STACKS-1:0] check_stk_tx_flit;
  logic   [ STACKS-1:0] check_stk_rx_flit_valid;
  flit_t  [ STACKS-1:0] check_stk_rx_flit;

  rd2d_bond_xbar u_check_xbar (
      .i_clk              (i_clk),
      .i_rst_n            (check_rst_n),
      .i_tx_place         (check_tx_place),
      .i_rx_place         (check_rx_place),
      .i_mod_tx_flit_en   (check_mod_tx_flit_en),
      .i_mod_tx_slot      (check_mod_tx_slot),
      .o_mod_tx_flit      (check_mod_tx_flit),
      .i_mod_rx_flit_valid(check_mod_rx_flit_valid),
      .i_mod_rx_slot      (check_mod_rx_slot),
      .i_mod_rx_flit      (check_mod_rx_flit),
      .o_stk_flit_en      (check_stk_flit_en),
      .i_stk_tx_flit      (check_stk_tx_flit),
      .o_stk_rx_flit_valid(check_stk_rx_flit_valid),
      .o_stk_rx_flit      (check_stk_rx_flit)
  );

  // transmit word count of each die, as the lane maps keep it
  logic     [SLIP_W-1:0] word_cnt [DIES];
  tx_mode_e              mode_seen[DIES];

  always @(posedge i_clk) begin
    for (int d = 0; d < DIES; d++) begin
      if (!i_rst_n) begin
        word_cnt[d]  <= '0;
        mode_seen[d] <= TXM_PRBS;
      end else begin
        word_cnt[d]  <= tx_mode[d] == TXM_DESKEW && mode_seen[d] != TXM_DESKEW ? '0 : word_cnt[d] + 1'b1;
        mode_seen[d] <= tx_mode[d];
      end
    end
  end

  // Both modules of a direction see the same delay, as after cross-module deskew, and the
  // receiver's phase counts the partner's word on its lanes.
  int unsigned                                                  delay;
  logic        [  DIES-1:0][MODULES-1:0][LANES-1:0][WORD_W-1:0] lane_q [1:MAX_DELAY];
  logic        [SLIP_W-1:0]                                     count_q[1:MAX_DELAY] [DIES];

  always @(posedge i_clk) begin
    lane_q[1] <= phy_tx_data;
    for (int d = 0; d < DIES; d++) count_q[1][d] <= word_cnt[d];
    for (int k = 2; k <= MAX_DELAY; k++) begin
      lane_q[k]  <= lane_q[k-1];
      count_q[k] <= count_q[k-1];
    end
  end

  always_comb begin
    for (int d = 0; d < DIES; d++) begin
      rx_word[d]  = delay == 0 ? phy_tx_data[1-d] : lane_q[delay][1-d];
      rx_phase[d] = delay == 0 ? word_cnt[1-d] : count_q[delay][1-d];
    end
  end

  // stack models: numbered flits while sending, tagged idle flits otherwise
  typedef struct {
    flit_t       flit;
    int unsigned sent;
  } sent_t;

  sent_t       in_flight   [DIES] [STACKS] [$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned number      [DIES] [STACKS];
  int unsigned idle_number;
  int unsigned checked     [DIES] [STACKS];
  int unsigned idle_seen   [DIES] [STACKS];
  int unsigned enables     [DIES] [STACKS];
  bit          sending     [DIES];
  bit          receiving   [DIES];
  bit          counting;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic flit_t make_flit(input int die, input int stack, input bit counted,
                                      input int unsigned index);
    logic [FLIT_WORDS-1:0][WORD_W-1:0] words;
    for (int w = 0; w < FLIT_WORDS; w++) words[w] = $urandom();
    words[0] = {MAGIC, 6'd0, counted, 1'(die), 1'(stack), 15'(index)};
    words[FLIT_WORDS/2] = words[0];
    return flit_t'(words);
  endfunction

  function automatic bit counted_flit(input flit_t flit);
    return flit[17];
  endfunction

  task automatic check_arrival(input int die, input int stack, input flit_t flit);
    logic [WORD_W-1:0] head;
    sent_t expected;
    head = flit[WORD_W-1:0];
    if (head[31:24] != MAGIC || head[16] != 1'(1 - die) || head[15] != 1'(stack)) begin
      fail($sformatf("die %0d stack %0d received %08h", die, stack, head));
      return;
    end
    if (!counted_flit(flit)) begin
      idle_seen[die][stack]++;
      return;
    end
    if (in_flight[die][stack].size() == 0) begin
      fail($sformatf("die %0d stack %0d received flit %0d twice or unsent", die, stack, head[14:0]
           ));
      return;
    end
    expected = in_flight[die][stack].pop_front();
    if (flit !== expected.flit) begin
      fail($sformatf(
           "die %0d stack %0d received flit %0d where %0d was next",
           die,
           stack,
           head[14:0],
           expected.flit[14:0]
           ));
    end else if (cycle - expected.sent != RETURN_CYCLES + delay) begin
      fail($sformatf(
           "die %0d stack %0d flit %0d took %0d clocks over a delay of %0d",
           die,
           stack,
           head[14:0],
           cycle - expected.sent,
           delay
           ));
    end else begin
      checked[die][stack]++;
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
      for (int d = 0; d < DIES; d++) begin
        for (int s = 0; s < STACKS; s++) stk_tx_flit[d][s] <= make_flit(d, s, 1'b0, 0);
      end
    end else begin
      for (int d = 0; d < DIES; d++) begin
        for (int s = 0; s < STACKS; s++) begin
          if (stk_flit_en[d][s]) begin
            if (counting) enables[d][s]++;
            if (counted_flit(stk_tx_flit[d][s])) begin
              in_flight[1-d][s].push_back('{flit: stk_tx_flit[d][s], sent: cycle});
            end
            if (sending[d]) begin
              stk_tx_flit[d][s] <= make_flit(d, s, 1'b1, number[d][s]);
              number[d][s]++;
            end else begin
              stk_tx_flit[d][s] <= make_flit(d, s, 1'b0, idle_number);
              idle_number++;
            end
          end
          if (stk_rx_flit_valid[d][s] && receiving[d]) begin
            check_arrival(d, s, stk_rx_flit[d][s]);
          end
        end
      end
      cycle <= cycle + 1;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "watchdog expired");
  end

  // one direction's placement and the width of each module's map
  typedef struct {
    place_e place;
    width_e width[MODULES];
  } direction_t;

  function automatic bit carries(input place_e place, input int module_index);
    unique case (place)
      PLACE_M0: return module_index == 0;
      PLACE_M1: return module_index == 1;
      default:  return 1'b1;
    endcase
  endfunction

  function automatic lane_map_t make_map(input width_e width);
    lane_map_t   map;
    int unsigned failures;
    map.width  = width;
    map.failed = '0;
    if (width == WIDTH_X64) begin
      failures = $urandom_range(SPARE_LANES);
      while ($countones(map.failed) < failures) map.failed[$urandom_range(LANES-1)] = 1'b1;
    end
    return map;
  endfunction

  function automatic direction_t random_direction();
    direction_t direction;
    width_e widths[3] = '{WIDTH_X64, WIDTH_X32_LO, WIDTH_X32_HI};
    direction.place = place_e'($urandom_range(2));
    for (int m = 0; m < MODULES; m++) begin
      direction.width[m] = carries(direction.place, m) ? widths[$urandom_range(2)] : WIDTH_NONE;
    end
    return direction;
  endfunction

  // flit enables expected per stack over the traffic window
  function automatic int unsigned expected_enables(input direction_t direction, input int stack);
    int unsigned carrier;
    int unsigned flits;
    carrier = direction.place == PLACE_SPLIT ? stack : direction.place == PLACE_M1 ? 1 : 0;
    flits   = direction.width[carrier] == WIDTH_X64 ? TRAFFIC_CYCLES : TRAFFIC_CYCLES / 2;
    return direction.place == PLACE_SPLIT ? flits : flits / 2;
  endfunction

  // training moves the transmitters to prbs, applies the maps and placements, and
  // may restart the word count with the deskew pattern before flits flow
  task automatic run_phase(input string name, input direction_t direction[DIES], input bit restart);
    int unsigned expected;
    @(negedge i_clk);
    tx_mode = '{TXM_PRBS, TXM_PRBS};
    repeat (2) @(negedge i_clk);
    for (int d = 0; d < DIES; d++) begin
      tx_place[d] = direction[d].place;
      for (int m = 0; m < MODULES; m++) tx_map[d][m] = make_map(direction[d].width[m]);
    end
    delay = $urandom_range(MAX_DELAY);
    repeat (MAP_SETTLE) @(negedge i_clk);
    if (restart) begin
      tx_mode = '{TXM_DESKEW, TXM_DESKEW};
      repeat ($urandom_range(40, 5)) @(negedge i_clk);
    end
    tx_mode = '{TXM_FLIT, TXM_FLIT};
    repeat (6 + delay) @(negedge i_clk);
    receiving = '{1'b1, 1'b1};
    repeat (4) @(negedge i_clk);

    sending  = '{1'b1, 1'b1};
    enables  = '{default: 0};
    counting = 1'b1;
    repeat (TRAFFIC_CYCLES) @(negedge i_clk);
    counting = 1'b0;
    sending  = '{1'b0, 1'b0};
    repeat (16 + delay) @(negedge i_clk);
    receiving = '{1'b0, 1'b0};

    for (int d = 0; d < DIES; d++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (in_flight[1-d][s].size() != 0) begin
          fail($sformatf(
               "%s: %0d flits of die %0d stack %0d never arrived",
               name,
               in_flight[1-d][s].size(),
               d,
               s
               ));
          in_flight[1-d][s].delete();
        end
        expected = expected_enables(direction[d], s);
        if (enables[d][s] + 1 < expected || enables[d][s] > expected + 1) begin
          fail($sformatf(
               "%s: die %0d stack %0d had %0d flit enables, expected %0d",
               name,
               d,
               s,
               enables[d][s],
               expected
               ));
        end
      end
    end
    $display("%s: places %s and %s, widths %s %s and %s %s, delay %0d", name,
             direction[0].place.name(), direction[1].place.name(), direction[0].width[0].name(),
             direction[0].width[1].name(), direction[1].width[0].name(),
             direction[1].width[1].name(), delay);
  endtask

  function automatic place_e shared_place();
    return $urandom_range(1) ? PLACE_M1 : PLACE_M0;
  endfunction

  // new port values for the driven crossbar, settled before the outputs are read
  task automatic drive_check_ports();
    for (int m = 0; m < MODULES; m++) begin
      check_mod_tx_flit_en[m] = 1'($urandom_range(1));
      check_mod_tx_slot[m] = 1'($urandom_range(1));
      check_mod_rx_flit_valid[m] = 1'($urandom_range(1));
      check_mod_rx_slot[m] = 1'($urandom_range(1));
      check_mod_rx_flit[m] = make_flit(1, m, 1'b1, $urandom_range(1000));
    end
    for (int s = 0; s < STACKS; s++)
      check_stk_tx_flit[s] = make_flit(0, s, 1'b1, $urandom_range(1000));
    #1;
  endtask

  task automatic check_split_routing(input string when);
    for (int s = 0; s < STACKS; s++) begin
      if (check_mod_tx_flit[s] !== check_stk_tx_flit[s]
          || check_stk_flit_en[s] !== check_mod_tx_flit_en[s]
          || check_stk_rx_flit_valid[s] !== check_mod_rx_flit_valid[s]
          || check_stk_rx_flit[s] !== check_mod_rx_flit[s]) begin
        fail($sformatf("%s: stack %0d not routed through module %0d", when, s, s));
      end
    end
  endtask

  // Reset and the first clock after it route as PLACE_SPLIT whatever the placement,
  // and the clock after that follows the shared placement given.
  task automatic run_reset_routing();
    int unsigned carrier;
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      @(negedge i_clk);
      check_tx_place = shared_place();
      check_rx_place = shared_place();
      check_rst_n = 1'b0;
      for (int k = 0; k < RESET_CYCLES; k++) begin
        @(negedge i_clk);
        drive_check_ports();
        check_split_routing($sformatf("round %0d, reset clock %0d", round, k));
      end
      check_rst_n = 1'b1;
      drive_check_ports();
      check_split_routing($sformatf("round %0d, first clock after reset", round));

      @(negedge i_clk);
      drive_check_ports();
      carrier = check_tx_place == PLACE_M1 ? 1 : 0;
      if (check_mod_tx_flit[carrier] !== check_stk_tx_flit[check_mod_tx_slot[carrier]]) begin
        fail($sformatf("round %0d: module %0d does not carry the stack of its slot", round, carrier
             ));
      end
    end
    @(negedge i_clk);
    check_rst_n = 1'b0;
  endtask

  function automatic direction_t fixed(input place_e place, input width_e width0,
                                       input width_e width1);
    direction_t direction;
    direction.place = place;
    direction.width[0] = width0;
    direction.width[1] = width1;
    return direction;
  endfunction

  initial begin
    direction_t direction[DIES];
    errors = 0;
    number = '{default: 0};
    idle_number = 0;
    checked = '{default: 0};
    idle_seen = '{default: 0};
    enables = '{default: 0};
    sending = '{1'b0, 1'b0};
    receiving = '{1'b0, 1'b0};
    counting = 1'b0;
    delay = 0;
    tx_mode = '{TXM_PRBS, TXM_PRBS};
    tx_place = '{PLACE_SPLIT, PLACE_SPLIT};
    for (int d = 0; d < DIES; d++) begin
      for (int m = 0; m < MODULES; m++) tx_map[d][m] = '{width: WIDTH_NONE, failed: '0};
    end
    check_rst_n = 1'b0;
    check_tx_place = PLACE_SPLIT;
    check_rx_place = PLACE_SPLIT;
    drive_check_ports();
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    run_reset_routing();

    direction = '{
        fixed(PLACE_SPLIT, WIDTH_X64, WIDTH_X64),
        fixed(PLACE_SPLIT, WIDTH_X64, WIDTH_X64)
    };
    run_phase("split", direction, 1'b1);
    direction = '{fixed(PLACE_M0, WIDTH_X64, WIDTH_NONE), fixed(PLACE_SPLIT, WIDTH_X64, WIDTH_X64)};
    run_phase("module 0 shared", direction, 1'b1);
    direction = '{fixed(PLACE_M1, WIDTH_NONE, WIDTH_X64), fixed(PLACE_M0, WIDTH_X64, WIDTH_NONE)};
    run_phase("both shared", direction, 1'b0);
    direction = '{
        fixed(PLACE_SPLIT, WIDTH_X64, WIDTH_X32_HI),
        fixed(PLACE_M1, WIDTH_NONE, WIDTH_X32_LO)
    };
    run_phase("mixed widths", direction, 1'b1);
    direction = '{
        fixed(PLACE_M0, WIDTH_X32_LO, WIDTH_NONE),
        fixed(PLACE_M1, WIDTH_NONE, WIDTH_X32_HI)
    };
    run_phase("shared x32", direction, 1'b0);
    direction = '{
        fixed(PLACE_SPLIT, WIDTH_X32_LO, WIDTH_X32_HI),
        fixed(PLACE_SPLIT, WIDTH_X32_HI, WIDTH_X64)
    };
    run_phase("split x32", direction, 1'b1);

    for (int k = 0; k < RANDOM_PHASES; k++) begin
      direction = '{random_direction(), random_direction()};
      run_phase($sformatf("random %0d", k), direction, 1'($urandom_range(1)));
    end

    for (int d = 0; d < DIES; d++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (checked[d][s] < 1000 || idle_seen[d][s] < 100) begin
          fail($sformatf(
               "die %0d stack %0d checked only %0d flits and %0d idle flits",
               d,
               s,
               checked[d][s],
               idle_seen[d][s]
               ));
        end
      end
    end
    if (errors != 0) $fatal(1, "tb_bond_xbar: %0d errors", errors);
    $display("tb_bond_xbar: %0d %0d %0d %0d flits checked in order on each stack", checked[0][0],
             checked[0][1], checked[1][0], checked[1][1]);
    $display("tb_bond_xbar: 1 passed, 0 failed");
    $finish;
  end

endmodule
