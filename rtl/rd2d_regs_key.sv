module rd2d_regs_key
  import rd2d_crypt_pkg::*;
(
    input  logic           i_sb_clk,
    input  logic           i_sb_rst_n,
    input  logic           i_write,
    input  logic           i_side,
    input  stream_t        i_stream,
    input  logic           i_set,
    input  logic    [ 3:0] i_word,
    input  logic    [31:0] i_wdata,
    input  logic    [ 3:0] i_strb,
    input  logic           i_link_clk,
    input  logic           i_link_rst_n,
    output logic           o_key_wr_valid,
    input  logic           i_key_wr_ready,
    output logic           o_key_wr_side,
    output stream_t        o_key_wr_stream,
    output logic           o_key_wr_set,
    output key_t           o_key_wr_key,
    output fixed_t         o_key_wr_fixed
);

  localparam int unsigned KEY_WORDS = KEY_W / WORD_W;
  localparam int unsigned FIXED_WORD = KEY_WORDS;
  localparam int unsigned KEY_SETS = SIDES * STREAMS * SETS;
  localparam int unsigned INDEX_W = $clog2(KEY_SETS);
  localparam int unsigned SETTLE_W = 3;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic side;
    stream_t stream;
    logic set;
    key_t key;
    fixed_t fixed;
  } commit_t;

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // sideband domain: staged words of every set, and commits in the order written
  key_t [KEY_SETS-1:0] key_r;
  key_t [KEY_SETS-1:0] key_nxt;
  fixed_t [KEY_SETS-1:0] fixed_r;
  fixed_t [KEY_SETS-1:0] fixed_nxt;
  logic [KEY_SETS-1:0] queued_r;
  logic [KEY_SETS-1:0] queued_nxt;
  index_t [KEY_SETS-1:0] order_r;
  logic [INDEX_W:0] head_r;
  logic [INDEX_W:0] tail_r;
  index_t write_index;
  index_t head_index;
  logic commit;
  logic push;
  logic pop;
  logic launch_valid;
  logic launch_ready;
  logic link_busy_sync;
  logic [SETTLE_W-1:0] settle_r;
  commit_t launch_data;

  // link domain
  logic commit_arrived;
  commit_t commit_dst;
  logic hold_r;

  assign write_index = {i_side, i_stream, i_set};
  assign head_index = order_r[head_r[INDEX_W-1:0]];
  assign commit = i_write && i_word == 4'(FIXED_WORD);

  // a set already waiting takes the new words with it, so it is queued once
  assign pop = launch_valid && launch_ready;
  assign push = commit && (!queued_r[write_index] || (pop && head_index == write_index));

  always_comb begin
    logic [31:0] word;
    word       = '0;
    key_nxt    = key_r;
    fixed_nxt  = fixed_r;
    queued_nxt = queued_r;

    // Staged words clear once handed on, so that a later commit of the set without new
    // key words never loads the same key a second time.
    if (pop) begin
      key_nxt[head_index]    = '0;
      fixed_nxt[head_index]  = '0;
      queued_nxt[head_index] = 1'b0;
    end

    if (i_write && i_word < 4'(KEY_WORDS)) begin
      word = merge_bytes(key_nxt[write_index][WORD_W*i_word[2:0]+:WORD_W], i_wdata, i_strb);
      key_nxt[write_index][WORD_W*i_word[2:0]+:WORD_W] = word;
    end
    if (commit) begin
      word = merge_bytes({1'b0, fixed_nxt[write_index]}, i_wdata, i_strb);
      fixed_nxt[write_index] = word[FIXED_W-1:0];
    end
    if (push) begin
      queued_nxt[write_index] = 1'b1;
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      key_r    <= '0;
      fixed_r  <= '0;
      queued_r <= '0;
      head_r   <= '0;
      tail_r   <= '0;
    end else begin
      key_r    <= key_nxt;
      fixed_r  <= fixed_nxt;
      queued_r <= queued_nxt;
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      if (push) begin
        tail_r <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      order_r <= '0;
    end else if (push) begin
      order_r[tail_r[INDEX_W-1:0]] <= write_index;
    end
  end

  // One commit crosses at a time. The crossing is ready again only after its acknowledge has
  // gone both ways, by which time the synchronized busy of the link side is already high, so a
  // commit still held there is never overwritten.
  assign launch_valid = head_r != tail_r && !link_busy_sync && &settle_r;
  assign launch_data = '{
          side: head_index[INDEX_W-1],
          stream: head_index[INDEX_W-2:1],
          set: head_index[0],
          key: key_r[head_index],
          fixed: fixed_r[head_index]
      };

  // A sideband reset can cut a handshake short while the link side still holds its acknowledge.
  // Launches wait seven sideband clocks after the reset so that the link side has dropped it and a
  // new request is seen as new, which holds while the link clock is no slower than this one.
  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      settle_r <= '0;
    end else if (!(&settle_r)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  rd2d_cdc_bundle #(
      .WIDTH($bits(commit_t))
  ) u_commit_cdc (
      .i_src_clk  (i_sb_clk),
      .i_src_rst_n(i_sb_rst_n),
      .i_src_valid(launch_valid),
      .o_src_ready(launch_ready),
      .i_src_data (launch_data),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(commit_arrived),
      .o_dst_data (commit_dst)
  );

  rd2d_sync #(
      .WIDTH(1)
  ) u_busy_sync (
      .i_clk   (i_sb_clk),
      .i_rst_n (i_sb_rst_n),
      .i_d     (hold_r),
      .o_q     (link_busy_sync),
      .o_q_next()
  );

  // link domain: the commit is offered until the key engine takes it
  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      hold_r <= 1'b0;
    end else if (commit_arrived) begin
      hold_r <= 1'b1;
    end else if (i_key_wr_ready) begin
      hold_r <= 1'b0;
    end
  end

  assign o_key_wr_valid  = hold_r;
  assign o_key_wr_side   = commit_dst.side;
  assign o_key_wr_stream = commit_dst.stream;
  assign o_key_wr_set    = commit_dst.set;
  assign o_key_wr_key    = commit_dst.key;
  assign o_key_wr_fixed  = commit_dst.fixed;

  // assertions
`ifndef SYNTHESIS
  property p_commit_not_overwritten;
    @(posedge i_link_clk) disable iff (!i_link_rst_n) commit_arrived |-> !hold_r;
  endproperty
  a_commit_not_overwritten :
  assert property (p_commit_not_overwritten);

  property p_commit_held;
    @(posedge i_link_clk) disable iff (!i_link_rst_n) o_key_wr_valid && !i_key_wr_ready
        |=> o_key_wr_valid && $stable(
        commit_dst
    );
  endproperty
  a_commit_held :
  assert property (p_commit_held);

  property p_queue_bound;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) (tail_r - head_r) <= (INDEX_W + 1)'(KEY_SETS);
  endproperty
  a_queue_bound :
  assert property (p_queue_bound);
`endif

endmodule
