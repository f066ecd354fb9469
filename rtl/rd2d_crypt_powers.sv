module rd2d_crypt_powers
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned POWERS = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  block_t              i_hash_key,
    output logic                o_busy,
    output logic                o_done,
    output block_t [POWERS-1:0] o_powers
);

  localparam int unsigned COUNT_W = $clog2(POWERS + 1);
  localparam int unsigned BUSY_CLOCKS = 2 * POWERS - 1;

  typedef logic [COUNT_W-1:0] count_t;

  logic                busy_r;
  logic                done_r;
  logic                kick_r;
  count_t              count_r;
  block_t              hash_r;
  block_t [POWERS-1:0] powers_r;
  logic                load;
  logic                mul_in_valid;
  block_t              mul_in_a;
  logic                mul_out_valid;
  block_t              mul_out;
  logic                last_power;

  assign load = i_start && !busy_r;
  assign last_power = count_r == count_t'(POWERS - 1);

  // H^(k+1) = H^k H, the next product issued as the last one leaves
  assign mul_in_valid = kick_r || (mul_out_valid && !last_power);
  assign mul_in_a = kick_r ? hash_r : mul_out;

  rd2d_crypt_gfmul u_gfmul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_in_valid),
      .i_a      (mul_in_a),
      .i_b      (hash_r),
      .o_valid  (mul_out_valid),
      .o_product(mul_out)
  );

  // handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      kick_r  <= 1'b0;
      count_r <= '0;
    end else begin
      kick_r <= load;
      done_r <= busy_r && mul_out_valid && last_power;
      if (load) begin
        busy_r  <= 1'b1;
        count_r <= count_t'(1);
      end else if (busy_r && mul_out_valid) begin
        busy_r  <= !last_power;
        count_r <= count_r + count_t'(1);
      end
    end
  end

  // powers
  always_ff @(posedge i_clk) begin
    if (load) begin
      hash_r      <= i_hash_key;
      powers_r[0] <= i_hash_key;
    end else if (busy_r && mul_out_valid) begin
      powers_r[count_r] <= mul_out;
    end
  end

  assign o_busy   = busy_r;
  assign o_done   = done_r;
  assign o_powers = powers_r;

`ifndef SYNTHESIS
  if (POWERS < 2) begin : g_powers_check
    $error("rd2d_crypt_powers: POWERS %0d must be at least 2", POWERS);
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_handshake_known :
  assert property (!$isunknown({o_busy, o_done}));

  a_busy_length :
  assert property (i_start && !o_busy |=> o_busy [* BUSY_CLOCKS] ##1 !o_busy && o_done);

  a_done_after_busy :
  assert property (o_done |-> !o_busy && $past(o_busy));

  a_one_product :
  assert property (mul_in_valid |=> !mul_in_valid);

  a_product_while_busy :
  assert property (mul_out_valid |-> busy_r);

  a_outputs_known :
  assert property (o_done |-> !$isunknown(o_powers));
`endif

endmodule
