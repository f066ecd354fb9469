module tb_bond_turns;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned CYCLES = 4000;

  // entry and beat channels, at the proof's sizes and at the send queue depth of the block
  localparam bit BEATS[BENCHES] = '{1'b0, 1'b1, 1'b0, 1'b1};
  localparam int unsigned SEND_DEPTH[BENCHES] = '{2, 2, 16, 16};
  localparam int unsigned LINK_DEPTH[BENCHES] = '{2, 2, 6, 6};
  localparam int unsigned RECV_DEPTH[BENCHES] = '{2, 2, 4, 4};

  typedef struct {
    int unsigned offer_pct;
    int unsigned last_pct;
    int unsigned take_pct;
    int unsigned deliver_pct;
    int unsigned ready_pct;
    int unsigned reset_pm;
    int unsigned handshake_pct;
    int unsigned retrain_pm;
    int unsigned retrain_max;
  } knobs_t;

  typedef struct {
    longint outputs;
    longint link_resets;
    longint accepted_down;
    longint gaps;
  } counts_t;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  logic [BENCHES-1:0]      offer;
  logic [BENCHES-1:0]      last;
  logic [BENCHES-1:0][1:0] take;
  logic [BENCHES-1:0][1:0] deliver;
  logic [BENCHES-1:0]      retrain;
  logic [BENCHES-1:0]      out_ready;
  logic [BENCHES-1:0]      link_reset;
  logic [BENCHES-1:0]      send_flush;
  logic [BENCHES-1:0]      recv_flush;
  logic [BENCHES-1:0]      init;

  logic [BENCHES-1:0]      up;
  logic [BENCHES-1:0]      accept;
  logic [BENCHES-1:0]      out_fire;
  logic [BENCHES-1:0]      gap;

  for (genvar b = 0; b < BENCHES; b++) begin : g_bench
    rd2d_bond_turns_harness #(
        .BEATS     (BEATS[b]),
        .SEND_DEPTH(SEND_DEPTH[b]),
        .LINK_DEPTH(LINK_DEPTH[b]),
        .RECV_DEPTH(RECV_DEPTH[b])
    ) u_harness (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_offer     (offer[b]),
        .i_last      (last[b]),
        .i_take      (take[b]),
        .i_deliver   (deliver[b]),
        .i_retrain   (retrain[b]),
        .i_out_ready (out_ready[b]),
        .i_link_reset(link_reset[b]),
        .i_send_flush(send_flush[b]),
        .i_recv_flush(recv_flush[b]),
        .i_init      (init[b])
    );

    assign up[b]       = u_harness.up;
    assign accept[b]   = u_harness.accept;
    assign out_fire[b] = u_harness.out_fire;
    assign gap[b]      = u_harness.recv_flush && u_harness.expect_r != u_harness.lost_to_r;
  end

  // stimulus
  knobs_t knobs[BENCHES];
  counts_t counts[BENCHES] = '{default: '{default: 0}};
  int unsigned retrain_left[BENCHES];
  int unsigned retrains[BENCHES];

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic knobs_t draw_knobs();
    knobs_t k;
    k.offer_pct = $urandom_range(100, 10);
    k.last_pct = $urandom_range(90, 5);
    k.take_pct = $urandom_range(100, 10);
    k.deliver_pct = $urandom_range(100, 10);
    k.ready_pct = $urandom_range(100, 10);
    k.reset_pm = $urandom_range(20);
    k.handshake_pct = $urandom_range(60, 5);
    k.retrain_pm = $urandom_range(10);
    k.retrain_max = $urandom_range(60, 1);
    return k;
  endfunction

  task automatic drive(int unsigned b);
    offer[b] = chance(knobs[b].offer_pct);
    last[b]  = chance(knobs[b].last_pct);
    for (int s = 0; s < 2; s++) begin
      take[b][s]    = chance(knobs[b].take_pct);
      deliver[b][s] = chance(knobs[b].deliver_pct);
    end
    out_ready[b]  = chance(knobs[b].ready_pct);
    link_reset[b] = $urandom_range(999) < knobs[b].reset_pm;
    send_flush[b] = chance(knobs[b].handshake_pct);
    recv_flush[b] = chance(knobs[b].handshake_pct);
    init[b]       = chance(knobs[b].handshake_pct);

    // a retrain pauses both stacks for a while
    if (retrain_left[b] == 0 && $urandom_range(999) < knobs[b].retrain_pm) begin
      retrain_left[b] = $urandom_range(knobs[b].retrain_max, 1);
      retrains[b]++;
    end
    retrain[b] = retrain_left[b] != 0;
    if (retrain_left[b] != 0) retrain_left[b]--;
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int b = 0; b < BENCHES; b++) begin
        counts[b].outputs <= counts[b].outputs + longint'(out_fire[b]);
        counts[b].link_resets <= counts[b].link_resets + longint'(up[b] && link_reset[b]);
        counts[b].accepted_down <= counts[b].accepted_down + longint'(accept[b] && !up[b]);
        counts[b].gaps <= counts[b].gaps + longint'(gap[b]);
      end
    end
  end

  // Every run starts from reset with its own seed and knobs, so +first_run=N +runs=1
  // repeats run N of a failing test on its own.
  int unsigned seed;
  int unsigned runs;
  int unsigned first_run;
  bit short_of_targets;

  initial begin
    seed = $urandom();
    if (!$value$plusargs("runs=%d", runs)) runs = 200;
    if (!$value$plusargs("first_run=%d", first_run)) first_run = 0;
    offer = '0;
    last = '0;
    take = '0;
    deliver = '0;
    retrain = '0;
    out_ready = '0;
    link_reset = '0;
    send_flush = '0;
    recv_flush = '0;
    init = '0;
    for (int b = 0; b < BENCHES; b++) retrains[b] = 0;

    for (int run = first_run; run < first_run + runs; run++) begin
      $display("tb_bond_turns: run %0d from %0t", run, $time);
      process::self().srandom(seed + run);
      i_rst_n = 1'b0;
      for (int b = 0; b < BENCHES; b++) begin
        knobs[b] = draw_knobs();
        retrain_left[b] = 0;
      end
      repeat (2) @(negedge i_clk);
      i_rst_n = 1'b1;
      repeat (CYCLES) begin
        for (int b = 0; b < BENCHES; b++) drive(b);
        @(negedge i_clk);
      end
    end

    for (int b = 0; b < BENCHES; b++) begin
      $display(
          "tb_bond_turns: bench %0d (BEATS %0d, depths %0d %0d %0d): %0d outputs, %0d link resets, %0d accepted while down, %0d gaps, %0d retrains",
          b, BEATS[b], SEND_DEPTH[b], LINK_DEPTH[b], RECV_DEPTH[b], counts[b].outputs,
          counts[b].link_resets, counts[b].accepted_down, counts[b].gaps, retrains[b]);
      // a sweep must average an event of each kind per run, which a single run may not
      if (runs >= 20 && (counts[b].outputs < 100 * runs || counts[b].link_resets < runs ||
          counts[b].accepted_down < runs || counts[b].gaps < runs || retrains[b] < runs)) begin
        $error("tb_bond_turns: bench %0d did not reach its stimulus targets", b);
        short_of_targets = 1'b1;
      end
    end
    if (!short_of_targets) $display("tb_bond_turns: PASS, %0d runs of %0d clocks", runs, CYCLES);
    $finish;
  end

endmodule
