module rd2d_crypt_key
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned STACKS = 1,
    parameter int unsigned POWERS = HASH_POWERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // commits from the register file
    input  logic    i_wr_valid,
    output logic    o_wr_ready,
    input  logic    i_wr_side,
    input  stream_t i_wr_stream,
    input  logic    i_wr_set,
    input  key_t    i_wr_key,
    input  fixed_t  i_wr_fixed,

    // requests of the register file and integrity failures
    input logic [STREAMS-1:0] i_switch_req,
    input logic [STREAMS-1:0] i_invalidate,

    // send side
    input  logic [STACKS-1:0][STREAMS-1:0] i_tx_switch,
    output logic [STACKS-1:0][STREAMS-1:0] o_tx_switch_pending,
    output logic [STACKS-1:0][STREAMS-1:0] o_tx_set,

    // receive side
    input  logic [STACKS-1:0][STREAMS-1:0] i_rx_switch,
    input  logic [STACKS-1:0][STREAMS-1:0] i_rx_retire,
    input  logic [STACKS-1:0][STREAMS-1:0] i_rx_exchange,
    input  logic [STACKS-1:0][STREAMS-1:0] i_rx_exchange_set,
    input  logic [STACKS-1:0][STREAMS-1:0] i_rx_exchange_valid,
    output logic [STACKS-1:0][STREAMS-1:0] o_rx_set,
    output logic [STACKS-1:0][STREAMS-1:0] o_rx_keep,

    // expanded sets
    output schedule_t [SIDES-1:0][STREAMS-1:0][SETS-1:0]             o_schedule,
    output block_t    [SIDES-1:0][STREAMS-1:0][SETS-1:0][POWERS-1:0] o_powers,
    output fixed_t    [SIDES-1:0][STREAMS-1:0][SETS-1:0]             o_fixed,

    // status
    output logic [  SIDES-1:0][STREAMS-1:0][SETS-1:0] o_key_valid,
    output logic [STREAMS-1:0]                        o_switch_pending,
    output logic                                      o_key_refused
);

  localparam int unsigned COMMIT_CLOCKS = 256;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CHECK,
    ST_EXPAND,
    ST_POWERS
  } state_t;

  typedef logic [SIDES-1:0][STREAMS-1:0][SETS-1:0] set_flags_t;
  typedef logic [STACKS-1:0][STREAMS-1:0] stack_bits_t;

  state_t                                                       state_r;
  logic                                                         side_r;
  stream_t                                                      stream_r;
  logic                                                         set_r;
  fixed_t                                                       fixed_r;
  key_t                                                         key_r;
  logic                                                         cancel_r;
  logic                                                         refused_r;
  set_flags_t                                                   valid_r;
  set_flags_t                                                   valid_nxt;
  set_flags_t                                                   invalidate;
  set_flags_t                                                   target;
  stack_bits_t                                                  pending_r;
  stack_bits_t                                                  pending_nxt;
  stack_bits_t                                                  tx_set_r;
  stack_bits_t                                                  tx_set_nxt;
  stack_bits_t                                                  rx_set_r;
  stack_bits_t                                                  rx_set_nxt;
  stack_bits_t                                                  keep_r;
  stack_bits_t                                                  keep_nxt;
  stack_bits_t                                                  tx_taken;
  logic        [STREAMS-1:0]                                    request_taken;
  logic        [STREAMS-1:0]                                    request_refused;
  logic                                                         write_refused;
  logic                                                         start;
  logic                                                         expand_busy;
  logic                                                         expand_done;
  schedule_t                                                    expand_schedule;
  block_t                                                       hash_key;
  logic                                                         powers_busy;
  logic                                                         powers_done;
  block_t      [ POWERS-1:0]                                    powers;
  logic                                                         publish;
  schedule_t   [  SIDES-1:0][STREAMS-1:0][SETS-1:0]             schedule_r;
  block_t      [  SIDES-1:0][STREAMS-1:0][SETS-1:0][POWERS-1:0] powers_r;
  fixed_t      [  SIDES-1:0][STREAMS-1:0][SETS-1:0]             set_fixed_r;

  // The commit is staged for a clock before its flag is checked, which keeps
  // the ports off the wide load enables of the key engine.
  assign o_wr_ready = state_r == ST_IDLE;
  assign write_refused = state_r == ST_CHECK && valid_r[side_r][stream_r][set_r];
  assign start = state_r == ST_CHECK && !valid_r[side_r][stream_r][set_r];
  assign publish = state_r == ST_POWERS && powers_done;

  always_comb begin
    target = '0;
    target[side_r][stream_r][set_r] = 1'b1;
  end

  // An integrity failure keeps a switch that is pending, so that a stack that
  // has not switched yet still does and the stacks end on one set.
  always_comb begin
    tx_taken = i_tx_switch & pending_r;
    tx_set_nxt = tx_set_r ^ tx_taken;
    pending_nxt = pending_r & ~tx_taken;
    for (int n = 0; n < STREAMS; n++) begin
      logic pending_any;
      logic idle_valid;
      pending_any = 1'b0;
      for (int m = 0; m < STACKS; m++) pending_any |= pending_r[m][n];
      idle_valid = valid_r[SIDE_TX][n][!tx_set_r[0][n]];
      request_taken[n] = i_switch_req[n] && !pending_any && idle_valid && !i_invalidate[n];
      request_refused[n] = i_switch_req[n] && !pending_any && !idle_valid;
      for (int m = 0; m < STACKS; m++) begin
        if (request_taken[n]) begin
          pending_nxt[m][n] = 1'b1;
        end
      end
    end
  end

  // receive switch, retire and counter exchange
  always_comb begin
    rx_set_nxt = rx_set_r;
    keep_nxt   = keep_r;
    for (int m = 0; m < STACKS; m++) begin
      for (int n = 0; n < STREAMS; n++) begin
        if (i_rx_exchange[m][n]) begin
          rx_set_nxt[m][n] = i_rx_exchange_set[m][n];
          keep_nxt[m][n]   = 1'b0;
        end else if (i_rx_switch[m][n]) begin
          rx_set_nxt[m][n] = !rx_set_r[m][n];
          keep_nxt[m][n]   = 1'b1;
        end else if (i_rx_retire[m][n]) begin
          keep_nxt[m][n] = 1'b0;
        end
        if (i_invalidate[n]) begin
          keep_nxt[m][n] = 1'b0;
        end
      end
    end
  end

  // A set is invalidated when a stack leaves it and no stack still uses it
  // after this clock. In the bonded build the stacks leave at different times.
  always_comb begin
    invalidate = '0;
    for (int n = 0; n < STREAMS; n++) begin
      for (int s = 0; s < SETS; s++) begin
        logic tx_left;
        logic tx_used;
        logic rx_left;
        logic rx_used;
        logic rx_lost;
        tx_left = 1'b0;
        tx_used = 1'b0;
        rx_left = 1'b0;
        rx_used = 1'b0;
        rx_lost = 1'b0;
        for (int m = 0; m < STACKS; m++) begin
          tx_left |= tx_taken[m][n] && tx_set_r[m][n] == s[0];
          tx_used |= tx_set_nxt[m][n] == s[0];
          rx_left |= i_rx_retire[m][n] && !i_rx_exchange[m][n] && !i_rx_switch[m][n]
              && rx_set_r[m][n] != s[0];
          rx_left |= i_rx_exchange[m][n] && i_rx_exchange_valid[m][n]
              && (i_rx_exchange_set[m][n] != rx_set_r[m][n] || keep_r[m][n])
              && i_rx_exchange_set[m][n] != s[0];
          rx_lost |= i_rx_exchange[m][n] && !i_rx_exchange_valid[m][n];
          rx_used |= rx_set_nxt[m][n] == s[0] || keep_nxt[m][n];
        end
        invalidate[SIDE_TX][n][s] = i_invalidate[n] || (tx_left && !tx_used);
        invalidate[SIDE_RX][n][s] = i_invalidate[n] || rx_lost || (rx_left && !rx_used);
      end
    end
  end

  // A set rises only when its expansion is done and nothing invalidated it
  // meanwhile, so a commit that races an invalidation must be made again.
  always_comb begin
    valid_nxt = valid_r & ~invalidate;
    if (publish && !cancel_r && (target & invalidate) == '0) begin
      valid_nxt = valid_nxt | target;
    end
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      side_r    <= 1'b0;
      stream_r  <= '0;
      set_r     <= 1'b0;
      cancel_r  <= 1'b0;
      refused_r <= 1'b0;
      valid_r   <= '0;
      pending_r <= '0;
      tx_set_r  <= '0;
      rx_set_r  <= '0;
      keep_r    <= '0;
    end else begin
      refused_r <= write_refused || |request_refused;
      valid_r   <= valid_nxt;
      pending_r <= pending_nxt;
      tx_set_r  <= tx_set_nxt;
      rx_set_r  <= rx_set_nxt;
      keep_r    <= keep_nxt;
      case (state_r)
        ST_IDLE: begin
          side_r   <= i_wr_side;
          stream_r <= i_wr_stream;
          set_r    <= i_wr_set;
          cancel_r <= 1'b0;
          if (i_wr_valid) begin
            state_r <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_r <= start ? ST_EXPAND : ST_IDLE;
        end
        ST_EXPAND: begin
          if (expand_done) begin
            state_r <= ST_POWERS;
          end
        end
        default: begin
          if (powers_done) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
      if (state_r != ST_IDLE && (target & invalidate) != '0) begin
        cancel_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_ready) begin
      key_r   <= i_wr_key;
      fixed_r <= i_wr_fixed;
    end
  end

  // key engine
  rd2d_crypt_expand u_expand (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (start),
      .i_key     (key_r),
      .o_busy    (expand_busy),
      .o_done    (expand_done),
      .o_schedule(expand_schedule),
      .o_hash_key(hash_key)
  );

  rd2d_crypt_powers #(
      .POWERS(POWERS)
  ) u_powers (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (expand_done),
      .i_hash_key(hash_key),
      .o_busy    (powers_busy),
      .o_done    (powers_done),
      .o_powers  (powers)
  );

  // Sets are written only from the finished engine into a set whose flag is
  // clear. A cancelled commit still writes its set, which stays invalid.
  for (genvar d = 0; d < SIDES; d++) begin : g_side
    for (genvar n = 0; n < STREAMS; n++) begin : g_stream
      for (genvar s = 0; s < SETS; s++) begin : g_set
        always_ff @(posedge i_clk) begin
          if (publish && target[d][n][s]) begin
            schedule_r[d][n][s]  <= expand_schedule;
            powers_r[d][n][s]    <= powers;
            set_fixed_r[d][n][s] <= fixed_r;
          end
        end
      end
    end
  end

  // outputs
  always_comb begin
    o_switch_pending = '0;
    for (int m = 0; m < STACKS; m++) o_switch_pending |= pending_r[m];
  end

  assign o_tx_switch_pending = pending_r;
  assign o_tx_set            = tx_set_r;
  assign o_rx_set            = rx_set_r;
  assign o_rx_keep           = keep_r;
  assign o_schedule          = schedule_r;
  assign o_powers            = powers_r;
  assign o_fixed             = set_fixed_r;
  assign o_key_valid         = valid_r;
  assign o_key_refused       = refused_r;

`ifndef SYNTHESIS
  if (STACKS < 1 || STACKS > 2) begin : g_stacks_check
    $error("rd2d_crypt_key: STACKS %0d must be 1 or 2", STACKS);
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_control_known :
  assert property (!$isunknown(
      {state_r, valid_r, pending_r, tx_set_r, rx_set_r, keep_r, o_key_refused}
  ));

  a_commit_bound :
  assert property (i_wr_valid && o_wr_ready |-> ##[1:COMMIT_CLOCKS] o_wr_ready);

  a_engine_in_state :
  assert property (expand_busy |-> state_r == ST_EXPAND);

  a_powers_in_state :
  assert property (powers_busy |-> state_r == ST_POWERS);

  a_target_invalid :
  assert property (state_r inside {ST_EXPAND, ST_POWERS} && !cancel_r |-> (valid_r & target) == '0);

  a_rise_on_publish :
  assert property ((valid_nxt & ~valid_r) != '0 |-> publish && (valid_nxt & ~valid_r) == target);

  a_tx_stacks_agree :
  assert property (o_switch_pending == '0 |-> tx_set_r == {STACKS{tx_set_r[0]}});

  a_switch_when_pending :
  assert property ((i_tx_switch & ~pending_r) == '0);

  a_rx_switch_once :
  assert property ((i_rx_switch & keep_r & ~i_rx_exchange) == '0);

  a_retire_kept :
  assert property ((i_rx_retire & ~keep_r & ~i_rx_exchange) == '0);

  for (genvar d = 0; d < SIDES; d++) begin : g_side_check
    for (genvar n = 0; n < STREAMS; n++) begin : g_stream_check
      for (genvar s = 0; s < SETS; s++) begin : g_set_check
        a_valid_set_stable :
        assert property (valid_r[d][n][s] |=> $stable(
            {schedule_r[d][n][s], powers_r[d][n][s], set_fixed_r[d][n][s]}
        ));
      end
    end
  end
`endif

endmodule
