module rd2d_crypt_aes
  import rd2d_crypt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  schedule_t [SCHEDULES-1:0] i_schedules,
    input  logic                      i_valid,
    input  logic                      i_key_sel,
    input  block_t                    i_block,
    output logic                      o_valid,
    output logic                      o_key_sel,
    output block_t                    o_block
);

  logic   [ROUND_KEYS-1:0] valid_r;
  logic   [ROUND_KEYS-1:0] key_sel_r;
  block_t [ROUND_KEYS-1:0] state_r;
  block_t [ROUND_KEYS-1:0] state_nxt;

  // initial add round key
  assign state_nxt[0] = i_block ^ i_schedules[i_key_sel][0];

  // Each stage takes its round key from the schedule named by the block it
  // holds, so blocks of both schedules can follow each other on every clock.
  for (genvar s = 1; s < ROUND_KEYS; s++) begin : g_round
    rd2d_crypt_round u_round (
        .i_state    (state_r[s-1]),
        .i_round_key(i_schedules[key_sel_r[s-1]][s]),
        .i_last     (s == ROUNDS),
        .o_state    (state_nxt[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      key_sel_r <= '0;
    end else begin
      valid_r   <= {valid_r[ROUND_KEYS-2:0], i_valid};
      key_sel_r <= {key_sel_r[ROUND_KEYS-2:0], i_key_sel};
    end
  end

  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
  end

  assign o_valid   = valid_r[ROUNDS];
  assign o_key_sel = key_sel_r[ROUNDS];
  assign o_block   = state_r[ROUNDS];

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_valid_known :
  assert property (!$isunknown(o_valid));

  a_valid_latency :
  assert property (i_valid |-> ##AES_LATENCY o_valid);

  a_valid_source :
  assert property (o_valid |-> $past(i_valid, AES_LATENCY));

  a_key_sel_travels :
  assert property (i_valid |-> ##AES_LATENCY o_key_sel == $past(i_key_sel, AES_LATENCY));

  a_block_known :
  assert property (o_valid |-> !$isunknown(o_block));
`endif

endmodule
