module rd2d_crypt_expand
  import rd2d_crypt_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_start,
    input  key_t      i_key,
    output logic      o_busy,
    output logic      o_done,
    output schedule_t o_schedule,
    output block_t    o_hash_key
);

  localparam int unsigned STEP_W = $clog2(ROUNDS + 1);
  localparam byte_t RCON_FIRST = 8'h01;

  typedef logic [STEP_W-1:0] step_t;

  logic      busy_r;
  logic      done_r;
  step_t     step_r;
  byte_t     rcon_r;
  logic      load;
  logic      last_step;
  schedule_t schedule_r;
  block_t    previous_r;
  block_t    current_r;
  block_t    state_r;
  block_t    state_nxt;
  word_t     sub_in;
  word_t     sub_out;
  word_t     mix;
  block_t    key_nxt;

  assign load = i_start && !busy_r;
  assign last_step = step_r == step_t'(ROUNDS);

  // Round key s+1 is made in step s from keys s-1 and s. Keys of even index
  // take the rotated word and the round constant, odd ones the plain word.
  assign sub_in = step_r[0] ? {current_r[103:96], current_r[127:104]} : current_r[127:96];

  for (genvar b = 0; b < WORD_W / BYTE_W; b++) begin : g_sbox
    rd2d_crypt_sbox u_sbox (
        .i_data(sub_in[BYTE_W*b+:BYTE_W]),
        .o_data(sub_out[BYTE_W*b+:BYTE_W])
    );
  end

  assign mix = sub_out ^ (step_r[0] ? WORD_W'(rcon_r) : '0);

  always_comb begin
    word_t word;
    word = mix;
    for (int w = 0; w < BLOCK_WORDS; w++) begin
      word = word ^ previous_r[WORD_W*w+:WORD_W];
      key_nxt[WORD_W*w+:WORD_W] = word;
    end
  end

  // hash key, one round per step on the round key just made
  rd2d_crypt_round u_round (
      .i_state    (state_r),
      .i_round_key(current_r),
      .i_last     (last_step),
      .o_state    (state_nxt)
  );

  // handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
      rcon_r <= RCON_FIRST;
    end else begin
      done_r <= busy_r && last_step;
      if (load) begin
        busy_r <= 1'b1;
        step_r <= step_t'(1);
        rcon_r <= RCON_FIRST;
      end else if (busy_r) begin
        busy_r <= !last_step;
        step_r <= last_step ? '0 : step_r + step_t'(1);
        if (step_r[0]) begin
          rcon_r <= xtime(rcon_r);
        end
      end
    end
  end

  // key registers and cipher state
  always_ff @(posedge i_clk) begin
    if (load) begin
      schedule_r[0] <= i_key[BLOCK_W-1:0];
      schedule_r[1] <= i_key[KEY_W-1:BLOCK_W];
      previous_r    <= i_key[BLOCK_W-1:0];
      current_r     <= i_key[KEY_W-1:BLOCK_W];
      state_r       <= i_key[BLOCK_W-1:0];
    end else if (busy_r) begin
      state_r <= state_nxt;
      if (!last_step) begin
        schedule_r[step_r+step_t'(1)] <= key_nxt;
        previous_r <= current_r;
        current_r <= key_nxt;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_schedule = schedule_r;
  assign o_hash_key = state_r;

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_handshake_known :
  assert property (!$isunknown({o_busy, o_done}));

  a_start_taken :
  assert property (i_start && !o_busy |=> o_busy);

  a_busy_length :
  assert property (i_start && !o_busy |=> o_busy [* ROUNDS] ##1 !o_busy && o_done);

  a_done_after_busy :
  assert property (o_done |-> !o_busy && $past(o_busy));

  a_done_pulse :
  assert property (o_done |=> !o_done);

  a_step_range :
  assert property (o_busy |-> step_r >= step_t'(1) && step_r <= step_t'(ROUNDS));

  a_outputs_known :
  assert property (o_done |-> !$isunknown({o_schedule, o_hash_key}));
`endif

endmodule
