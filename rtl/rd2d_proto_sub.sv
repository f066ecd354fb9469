module rd2d_proto_sub
  import rd2d_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_up,
    input  logic                 i_failed,
    input  logic                 i_active,
    input  logic                 i_s_axi_awvalid,
    output logic                 o_s_axi_awready,
    input  logic    [  ID_W-1:0] i_s_axi_awid,
    input  logic    [ LEN_W-1:0] i_s_axi_awlen,
    input  logic                 i_s_axi_wvalid,
    output logic                 o_s_axi_wready,
    input  logic    [DATA_W-1:0] i_s_axi_wdata,
    input  logic    [STRB_W-1:0] i_s_axi_wstrb,
    input  logic                 i_s_axi_wlast,
    output logic                 o_s_axi_bvalid,
    input  logic                 i_s_axi_bready,
    output logic    [  ID_W-1:0] o_s_axi_bid,
    output logic    [       1:0] o_s_axi_bresp,
    input  logic                 i_s_axi_arvalid,
    output logic                 o_s_axi_arready,
    input  logic    [  ID_W-1:0] i_s_axi_arid,
    input  logic    [ LEN_W-1:0] i_s_axi_arlen,
    output logic                 o_s_axi_rvalid,
    input  logic                 i_s_axi_rready,
    output logic    [  ID_W-1:0] o_s_axi_rid,
    output logic    [DATA_W-1:0] o_s_axi_rdata,
    output logic    [       1:0] o_s_axi_rresp,
    output logic                 o_s_axi_rlast,
    output logic                 o_aw_push,
    input  logic                 i_aw_ready,
    output logic                 o_w_push,
    output w_beat_t              o_w_beat,
    input  logic                 i_w_ready,
    output logic                 o_ar_push,
    input  logic                 i_ar_ready,
    input  logic                 i_b_valid,
    input  b_rsp_t               i_b_rsp,
    output logic                 o_b_pop,
    input  logic                 i_r_valid,
    input  r_beat_t              i_r_beat,
    output logic                 o_r_pop
);

  localparam int unsigned TAB_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned TAB_PTR_W = TAB_W + 1;

  typedef logic [TAB_PTR_W-1:0] tab_ptr_t;
  typedef logic [TAB_W-1:0] slot_t;
  typedef logic [MAX_OUTSTANDING-1:0] slot_mask_t;

  function automatic slot_t slot_of(slot_mask_t one_hot);
    slot_t slot = '0;
    for (int index = 0; index < int'(MAX_OUTSTANDING); index++) begin
      if (one_hot[index]) slot = slot | slot_t'(index);
    end
    return slot;
  endfunction

  // Outstanding transactions hold slots of a pool, taken from a list of free
  // slots and given back at completion. The slots of one id are chained from its
  // oldest to its newest. Each slot also counts the older slots of its class, so
  // that a link loss completes them in issue order.
  slot_mask_t wr_valid_r;
  slot_mask_t wr_oldest_r;
  slot_mask_t wr_newest_r;
  logic [MAX_OUTSTANDING-1:0][ID_W-1:0] wr_id_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] wr_next_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] wr_age_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] wr_free_r;
  tab_ptr_t wr_free_get_r;
  tab_ptr_t wr_free_put_r;
  tab_ptr_t wr_used_r;
  slot_mask_t rd_valid_r;
  slot_mask_t rd_oldest_r;
  slot_mask_t rd_newest_r;
  logic [MAX_OUTSTANDING-1:0][ID_W-1:0] rd_id_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] rd_next_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] rd_age_r;
  logic [MAX_OUTSTANDING-1:0][LEN_W-1:0] rd_left_r;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] rd_free_r;
  tab_ptr_t rd_free_get_r;
  tab_ptr_t rd_free_put_r;
  tab_ptr_t rd_used_r;

  // A request waits a cycle before it takes a slot, so the late AXI inputs and
  // send-queue readies load a single register. Its answer cannot come back
  // within that cycle. The count holds the staged request, so a free slot is
  // always there for it.
  logic wr_staged_r;
  logic [ID_W-1:0] wr_staged_id_r;
  logic rd_staged_r;
  logic [ID_W-1:0] rd_staged_id_r;
  logic [LEN_W-1:0] rd_staged_len_r;

  // ages are corrected a cycle after a slot is freed
  logic wr_freed_r;
  slot_t wr_age_gone_r;
  logic rd_freed_r;
  slot_t rd_age_gone_r;

  // outstanding counts, the staged request included
  tab_ptr_t wr_count_r;
  tab_ptr_t rd_count_r;

  // burst lengths in AW order for the W beats
  logic [MAX_OUTSTANDING-1:0][LEN_W-1:0] wr_len_r;
  tab_ptr_t wr_len_put_r;
  tab_ptr_t wr_data_r;
  logic [LEN_W-1:0] wr_beat_r;

  logic wr_drain_r;
  logic rd_drain_r;
  logic wr_busy;
  logic rd_busy;
  logic wr_empty_r;
  logic rd_empty_r;

  assign wr_busy = wr_count_r != '0;
  assign rd_busy = rd_count_r != '0;

  // write address
  logic wr_space;
  logic aw_normal;
  logic aw_failed;
  logic aw_take;

  // In FAILED a new write is taken only into an empty table, so writes from before
  // the loss that still owe W beats are answered first. The empty flag is a
  // register, a clock behind the count, so the FAILED ready comes from a flop.
  assign wr_space = wr_count_r != tab_ptr_t'(MAX_OUTSTANDING);
  assign aw_normal = i_up && !wr_drain_r && i_aw_ready && wr_space;
  assign aw_failed = i_failed && wr_drain_r && wr_empty_r;
  assign o_s_axi_awready = aw_normal || aw_failed;
  assign o_aw_push = i_s_axi_awvalid && aw_normal;
  assign aw_take = i_s_axi_awvalid && o_s_axi_awready;

  // write data, only for accepted addresses
  logic w_owed;
  logic w_normal;
  logic w_take;
  logic w_beat_last;

  assign w_owed = wr_data_r != wr_len_put_r;
  assign w_normal = i_up && !wr_drain_r && i_w_ready && w_owed;
  assign o_s_axi_wready = w_normal || (wr_drain_r && w_owed);
  assign o_w_push = i_s_axi_wvalid && w_normal;
  assign w_take = i_s_axi_wvalid && o_s_axi_wready;
  assign w_beat_last = wr_beat_r == wr_len_r[TAB_W'(wr_data_r)];
  assign o_w_beat = '{last: i_s_axi_wlast, strb: i_s_axi_wstrb, data: i_s_axi_wdata};

  // read address
  logic rd_space;
  logic ar_normal;
  logic ar_failed;
  logic ar_take;

  assign rd_space = rd_count_r != tab_ptr_t'(MAX_OUTSTANDING);
  assign ar_normal = i_up && !rd_drain_r && i_ar_ready && rd_space;
  assign ar_failed = i_failed && rd_drain_r && rd_empty_r;
  assign o_s_axi_arready = ar_normal || ar_failed;
  assign o_ar_push = i_s_axi_arvalid && ar_normal;
  assign ar_take = i_s_axi_arvalid && o_s_axi_arready;

  // link responses, gated while draining
  logic b_hold_valid;
  b_rsp_t b_hold_rsp;
  logic b_hold_ready;
  logic r_hold_valid;
  r_beat_t r_hold_beat;
  logic r_hold_ready;

  rd2d_proto_hold #(
      .WIDTH($bits(b_rsp_t))
  ) u_b_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_b_valid && !wr_drain_r),
      .i_data (i_b_rsp),
      .o_pop  (o_b_pop),
      .o_valid(b_hold_valid),
      .o_data (b_hold_rsp),
      .i_ready(b_hold_ready)
  );

  rd2d_proto_hold #(
      .WIDTH($bits(r_beat_t))
  ) u_r_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid && !rd_drain_r),
      .i_data (i_r_beat),
      .o_pop  (o_r_pop),
      .o_valid(r_hold_valid),
      .o_data (r_hold_beat),
      .i_ready(r_hold_ready)
  );

  // write completion
  logic wr_done;
  logic wr_retire_r;
  logic [ID_W-1:0] wr_retire_id_r;
  tab_ptr_t wr_unsent;
  slot_mask_t wr_first;
  logic [ID_W-1:0] wr_first_id;
  logic wr_err_valid_r;
  logic [ID_W-1:0] wr_err_id_r;
  logic wr_err_start;
  logic wr_err_done;
  logic b_link_done;

  always_comb begin
    wr_first_id = '0;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      wr_first[slot] = wr_valid_r[slot] && (wr_age_r[slot] == '0);
      if (wr_first[slot]) wr_first_id = wr_first_id | wr_id_r[slot];
    end
  end

  // The writes that still owe W beats are the youngest, so the oldest write has
  // all its beats whenever fewer writes owe beats than are outstanding.
  assign wr_unsent = wr_len_put_r - wr_data_r;
  assign wr_err_start = wr_drain_r && (wr_used_r != '0) && !wr_err_valid_r && !b_hold_valid &&
      !wr_retire_r && !wr_freed_r && (wr_unsent != wr_count_r);

  assign o_s_axi_bvalid = b_hold_valid || wr_err_valid_r;
  assign o_s_axi_bid = b_hold_valid ? b_hold_rsp.id : wr_err_id_r;
  assign o_s_axi_bresp = b_hold_valid ? b_hold_rsp.resp : RESP_SLVERR;
  assign b_hold_ready = i_s_axi_bready;
  assign b_link_done = b_hold_valid && i_s_axi_bready;
  assign wr_err_done = wr_err_valid_r && !b_hold_valid && i_s_axi_bready;
  assign wr_done = b_link_done || wr_err_done;

  // read completion
  logic rd_done;
  logic rd_beat_r;
  logic rd_beat_last_r;
  logic [ID_W-1:0] rd_beat_id_r;
  slot_mask_t rd_first;
  logic [ID_W-1:0] rd_first_id;
  logic [LEN_W-1:0] rd_first_left;
  logic rd_err_valid_r;
  logic [ID_W-1:0] rd_err_id_r;
  logic [LEN_W-1:0] rd_err_left_r;
  logic rd_err_start;
  logic rd_err_beat;
  logic rd_err_done;
  logic r_link_done;
  logic r_link_last;

  always_comb begin
    rd_first_id   = '0;
    rd_first_left = '0;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      rd_first[slot] = rd_valid_r[slot] && (rd_age_r[slot] == '0);
      if (rd_first[slot]) begin
        rd_first_id   = rd_first_id | rd_id_r[slot];
        rd_first_left = rd_first_left | rd_left_r[slot];
      end
    end
  end

  assign rd_err_start = rd_drain_r && (rd_used_r != '0) && !rd_err_valid_r && !r_hold_valid &&
      !rd_beat_r && !rd_freed_r;

  assign o_s_axi_rvalid = r_hold_valid || rd_err_valid_r;
  assign o_s_axi_rid = r_hold_valid ? r_hold_beat.id : rd_err_id_r;
  assign o_s_axi_rdata = r_hold_valid ? r_hold_beat.data : '0;
  assign o_s_axi_rresp = r_hold_valid ? r_hold_beat.resp : RESP_SLVERR;
  assign o_s_axi_rlast = r_hold_valid ? r_hold_beat.last : (rd_err_left_r == '0);
  assign r_hold_ready = i_s_axi_rready;
  assign r_link_done = r_hold_valid && i_s_axi_rready;
  assign r_link_last = r_link_done && r_hold_beat.last;
  assign rd_err_beat = rd_err_valid_r && !r_hold_valid && i_s_axi_rready;
  assign rd_err_done = rd_err_beat && (rd_err_left_r == '0);
  assign rd_done = r_link_last || rd_err_done;

  // drain from a link loss until the table is empty and the link is active
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_drain_r <= 1'b0;
      rd_drain_r <= 1'b0;
      wr_empty_r <= 1'b1;
      rd_empty_r <= 1'b1;
    end else begin
      wr_empty_r <= !wr_busy && !aw_take;
      rd_empty_r <= !rd_busy && !ar_take;
      if (!i_up) begin
        wr_drain_r <= 1'b1;
      end else if (i_active && !wr_busy) begin
        wr_drain_r <= 1'b0;
      end
      if (!i_up) begin
        rd_drain_r <= 1'b1;
      end else if (i_active && !rd_busy) begin
        rd_drain_r <= 1'b0;
      end
    end
  end

  // A completion reaches the table the cycle after its handshake, by a registered
  // id, because the response id comes late from the receive buffer. It frees the
  // oldest slot of its id, whose successor becomes the oldest. The counts change
  // at the handshake, so the readies do not wait for the table.
  slot_mask_t wr_gone;
  slot_mask_t wr_behind;
  logic wr_hit;
  logic wr_heir;
  slot_t wr_gone_slot;
  slot_t wr_gone_next;
  slot_t wr_gone_age;
  slot_t wr_new_slot;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] wr_age_fixed;
  slot_t wr_freed_slot_r;
  slot_t wr_free_head_r;
  tab_ptr_t wr_free_get_next;
  slot_t wr_free_at_get;
  slot_t wr_free_after_get;

  // The age of the freed slot is taken after the pending correction, which is
  // worked out beside the id compare rather than behind it.
  always_comb begin
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      wr_age_fixed[slot] = wr_age_r[slot];
      if (wr_freed_r && wr_age_r[slot] > wr_age_gone_r) begin
        wr_age_fixed[slot] = wr_age_r[slot] - 1'b1;
      end
    end
  end

  always_comb begin
    wr_gone_next = '0;
    wr_gone_age  = '0;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      wr_gone[slot] = wr_retire_r && wr_valid_r[slot] && wr_oldest_r[slot] &&
          (wr_id_r[slot] == wr_retire_id_r);
      if (wr_gone[slot]) begin
        wr_gone_next = wr_gone_next | wr_next_r[slot];
        wr_gone_age  = wr_gone_age | wr_age_fixed[slot];
      end
    end
  end

  assign wr_hit = wr_gone != '0;
  assign wr_heir = wr_hit && ((wr_gone & wr_newest_r) == '0);
  assign wr_gone_slot = slot_of(wr_gone);

  // The staged request joins behind the newest slot of its id, unless that slot
  // is freed in the same cycle.
  always_comb begin
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      wr_behind[slot] = wr_valid_r[slot] && wr_newest_r[slot] && !wr_gone[slot] &&
          (wr_id_r[slot] == wr_staged_id_r);
    end
  end

  assign wr_new_slot = wr_free_get_r != wr_free_put_r ? wr_free_head_r : wr_freed_slot_r;

  // write table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
      wr_staged_r <= 1'b0;
      wr_retire_r <= 1'b0;
      wr_count_r <= '0;
      wr_used_r <= '0;
      wr_free_get_r <= '0;
      wr_free_put_r <= tab_ptr_t'(MAX_OUTSTANDING);
      wr_freed_r <= 1'b0;
      wr_len_put_r <= '0;
      wr_data_r <= '0;
      wr_beat_r <= '0;
      wr_err_valid_r <= 1'b0;
    end else begin
      wr_staged_r <= aw_take;
      wr_retire_r <= wr_done;
      wr_count_r <= wr_count_r + tab_ptr_t'(aw_take) - tab_ptr_t'(wr_done);
      wr_used_r <= wr_used_r + tab_ptr_t'(wr_staged_r) - tab_ptr_t'(wr_freed_r);
      for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
        if (wr_gone[slot]) begin
          wr_valid_r[slot] <= 1'b0;
        end else if (wr_staged_r && wr_new_slot == slot_t'(slot)) begin
          wr_valid_r[slot] <= 1'b1;
        end
      end
      if (wr_staged_r) begin
        wr_free_get_r <= wr_free_get_next;
      end
      wr_freed_r <= wr_hit;
      if (wr_freed_r) begin
        wr_free_put_r <= wr_free_put_r + 1'b1;
      end
      if (aw_take) begin
        wr_len_put_r <= wr_len_put_r + 1'b1;
      end
      if (w_take) begin
        if (w_beat_last) begin
          wr_data_r <= wr_data_r + 1'b1;
          wr_beat_r <= '0;
        end else begin
          wr_beat_r <= wr_beat_r + 1'b1;
        end
      end
      if (wr_err_start) begin
        wr_err_valid_r <= 1'b1;
      end else if (wr_err_done) begin
        wr_err_valid_r <= 1'b0;
      end
    end
  end

  // The head of the free list is read a cycle ahead into a register, which takes
  // the slot freed in the cycle where it lands at the head. Both possible heads
  // are read from registers, and the staged flag only picks one.
  assign wr_free_get_next = wr_free_get_r + 1'b1;
  assign wr_free_at_get = wr_freed_r && wr_free_put_r == wr_free_get_r ? wr_freed_slot_r :
      wr_free_r[TAB_W'(wr_free_get_r)];
  assign wr_free_after_get = wr_freed_r && wr_free_put_r == wr_free_get_next ?
      wr_freed_slot_r : wr_free_r[TAB_W'(wr_free_get_next)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
        wr_free_r[slot] <= slot_t'(slot);
      end
      wr_free_head_r <= '0;
    end else begin
      if (wr_freed_r) begin
        wr_free_r[TAB_W'(wr_free_put_r)] <= wr_freed_slot_r;
      end
      wr_free_head_r <= wr_staged_r ? wr_free_after_get : wr_free_at_get;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      if (wr_staged_r && wr_new_slot == slot_t'(slot)) begin
        wr_id_r[slot] <= wr_staged_id_r;
        wr_oldest_r[slot] <= wr_behind == '0;
        wr_newest_r[slot] <= 1'b1;
        wr_age_r[slot] <= slot_t'(wr_used_r - tab_ptr_t'(wr_freed_r));
      end else begin
        if (wr_heir && wr_gone_next == slot_t'(slot)) begin
          wr_oldest_r[slot] <= 1'b1;
        end
        if (wr_staged_r && wr_behind[slot]) begin
          wr_newest_r[slot] <= 1'b0;
          wr_next_r[slot]   <= wr_new_slot;
        end
        wr_age_r[slot] <= wr_age_fixed[slot];
      end
    end
    if (aw_take) begin
      wr_staged_id_r <= i_s_axi_awid;
      wr_len_r[TAB_W'(wr_len_put_r)] <= i_s_axi_awlen;
    end
    if (wr_done) begin
      wr_retire_id_r <= b_hold_valid ? b_hold_rsp.id : wr_err_id_r;
    end
    if (wr_hit) begin
      wr_freed_slot_r <= wr_gone_slot;
      wr_age_gone_r <= wr_gone_age;
    end
    if (wr_err_start) begin
      wr_err_id_r <= wr_first_id;
    end
  end

  // read table, where a beat before the last counts down the beats of its read
  slot_mask_t rd_target;
  slot_mask_t rd_gone;
  slot_mask_t rd_behind;
  logic rd_hit;
  logic rd_heir;
  slot_t rd_gone_slot;
  slot_t rd_gone_next;
  slot_t rd_gone_age;
  slot_t rd_new_slot;
  logic [MAX_OUTSTANDING-1:0][TAB_W-1:0] rd_age_fixed;
  slot_t rd_freed_slot_r;
  slot_t rd_free_head_r;
  tab_ptr_t rd_free_get_next;
  slot_t rd_free_at_get;
  slot_t rd_free_after_get;

  always_comb begin
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      rd_age_fixed[slot] = rd_age_r[slot];
      if (rd_freed_r && rd_age_r[slot] > rd_age_gone_r) begin
        rd_age_fixed[slot] = rd_age_r[slot] - 1'b1;
      end
    end
  end

  always_comb begin
    rd_gone_next = '0;
    rd_gone_age  = '0;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      rd_target[slot] = rd_beat_r && rd_valid_r[slot] && rd_oldest_r[slot] &&
          (rd_id_r[slot] == rd_beat_id_r);
      rd_gone[slot] = rd_target[slot] && rd_beat_last_r;
      if (rd_gone[slot]) begin
        rd_gone_next = rd_gone_next | rd_next_r[slot];
        rd_gone_age  = rd_gone_age | rd_age_fixed[slot];
      end
      rd_behind[slot] = rd_valid_r[slot] && rd_newest_r[slot] && !rd_gone[slot] &&
          (rd_id_r[slot] == rd_staged_id_r);
    end
  end

  assign rd_hit = rd_gone != '0;
  assign rd_heir = rd_hit && ((rd_gone & rd_newest_r) == '0);
  assign rd_gone_slot = slot_of(rd_gone);
  assign rd_new_slot = rd_free_get_r != rd_free_put_r ? rd_free_head_r : rd_freed_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
      rd_staged_r <= 1'b0;
      rd_beat_r <= 1'b0;
      rd_count_r <= '0;
      rd_used_r <= '0;
      rd_free_get_r <= '0;
      rd_free_put_r <= tab_ptr_t'(MAX_OUTSTANDING);
      rd_freed_r <= 1'b0;
      rd_err_valid_r <= 1'b0;
      rd_err_left_r <= '0;
    end else begin
      rd_staged_r <= ar_take;
      rd_beat_r <= r_link_done || rd_err_done;
      rd_count_r <= rd_count_r + tab_ptr_t'(ar_take) - tab_ptr_t'(rd_done);
      rd_used_r <= rd_used_r + tab_ptr_t'(rd_staged_r) - tab_ptr_t'(rd_freed_r);
      for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
        if (rd_gone[slot]) begin
          rd_valid_r[slot] <= 1'b0;
        end else if (rd_staged_r && rd_new_slot == slot_t'(slot)) begin
          rd_valid_r[slot] <= 1'b1;
        end
      end
      if (rd_staged_r) begin
        rd_free_get_r <= rd_free_get_next;
      end
      rd_freed_r <= rd_hit;
      if (rd_freed_r) begin
        rd_free_put_r <= rd_free_put_r + 1'b1;
      end
      if (rd_err_start) begin
        rd_err_valid_r <= 1'b1;
        rd_err_left_r  <= rd_first_left;
      end else if (rd_err_done) begin
        rd_err_valid_r <= 1'b0;
      end else if (rd_err_beat) begin
        rd_err_left_r <= rd_err_left_r - 1'b1;
      end
    end
  end

  // The head of the free list is read a cycle ahead into a register, which takes
  // the slot freed in the cycle where it lands at the head. Both possible heads
  // are read from registers, and the staged flag only picks one.
  assign rd_free_get_next = rd_free_get_r + 1'b1;
  assign rd_free_at_get = rd_freed_r && rd_free_put_r == rd_free_get_r ? rd_freed_slot_r :
      rd_free_r[TAB_W'(rd_free_get_r)];
  assign rd_free_after_get = rd_freed_r && rd_free_put_r == rd_free_get_next ?
      rd_freed_slot_r : rd_free_r[TAB_W'(rd_free_get_next)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
        rd_free_r[slot] <= slot_t'(slot);
      end
      rd_free_head_r <= '0;
    end else begin
      if (rd_freed_r) begin
        rd_free_r[TAB_W'(rd_free_put_r)] <= rd_freed_slot_r;
      end
      rd_free_head_r <= rd_staged_r ? rd_free_after_get : rd_free_at_get;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      if (rd_staged_r && rd_new_slot == slot_t'(slot)) begin
        rd_id_r[slot] <= rd_staged_id_r;
        rd_left_r[slot] <= rd_staged_len_r;
        rd_oldest_r[slot] <= rd_behind == '0;
        rd_newest_r[slot] <= 1'b1;
        rd_age_r[slot] <= slot_t'(rd_used_r - tab_ptr_t'(rd_freed_r));
      end else begin
        if (rd_target[slot] && !rd_beat_last_r) begin
          rd_left_r[slot] <= rd_left_r[slot] - 1'b1;
        end
        if (rd_heir && rd_gone_next == slot_t'(slot)) begin
          rd_oldest_r[slot] <= 1'b1;
        end
        if (rd_staged_r && rd_behind[slot]) begin
          rd_newest_r[slot] <= 1'b0;
          rd_next_r[slot]   <= rd_new_slot;
        end
        rd_age_r[slot] <= rd_age_fixed[slot];
      end
    end
    if (ar_take) begin
      rd_staged_id_r  <= i_s_axi_arid;
      rd_staged_len_r <= i_s_axi_arlen;
    end
    if (r_link_done || rd_err_done) begin
      rd_beat_id_r   <= r_hold_valid ? r_hold_beat.id : rd_err_id_r;
      rd_beat_last_r <= !r_hold_valid || r_hold_beat.last;
    end
    if (rd_hit) begin
      rd_freed_slot_r <= rd_gone_slot;
      rd_age_gone_r <= rd_gone_age;
    end
    if (rd_err_start) begin
      rd_err_id_r <= rd_first_id;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_bvalid && !i_s_axi_bready |=> o_s_axi_bvalid && $stable(
      o_s_axi_bid
  ) && $stable(
      o_s_axi_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_rvalid && !i_s_axi_rready |=> o_s_axi_rvalid && $stable(
      o_s_axi_rid
  ) && $stable(
      o_s_axi_rlast
  ) && $stable(
      o_s_axi_rresp
  ));
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> i_s_axi_wlast == w_beat_last);
  a_wr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_count_r <= tab_ptr_t'(MAX_OUTSTANDING));
  a_rd_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_count_r <= tab_ptr_t'(MAX_OUTSTANDING));
  a_wr_unsent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_unsent <= wr_count_r);
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_count_r == wr_used_r - tab_ptr_t'(wr_freed_r) + tab_ptr_t'(wr_staged_r) -
        tab_ptr_t'(wr_retire_r));
  a_rd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_count_r == rd_used_r - tab_ptr_t'(rd_freed_r) + tab_ptr_t'(rd_staged_r) -
        tab_ptr_t'(rd_beat_r && rd_beat_last_r));
  a_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(wr_used_r) - int'(wr_freed_r) == $countones(wr_valid_r) &&
        int'(rd_used_r) - int'(rd_freed_r) == $countones(rd_valid_r));
  a_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_free_put_r - wr_free_get_r == tab_ptr_t'(MAX_OUTSTANDING) - wr_used_r &&
        rd_free_put_r - rd_free_get_r == tab_ptr_t'(MAX_OUTSTANDING) - rd_used_r);
  a_staged_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_staged_r |-> wr_free_get_r != wr_free_put_r || wr_freed_r) and
        (rd_staged_r |-> rd_free_get_r != rd_free_put_r || rd_freed_r));
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_retire_r |-> $onehot(wr_gone));
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_beat_r |-> $onehot(rd_target));
  a_b_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_link_done |-> wr_unsent != wr_count_r);

  // every chain runs from older to younger slots of one id, and the ages of the
  // slots in use are exactly 0 to one less than their number
  logic tables_sound;

  always_comb begin
    slot_mask_t wr_ages;
    slot_mask_t rd_ages;
    tables_sound = 1'b1;
    wr_ages = '0;
    rd_ages = '0;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      if (wr_valid_r[slot]) begin
        wr_ages[wr_age_r[slot]] = 1'b1;
        if (!wr_newest_r[slot] && !(wr_valid_r[wr_next_r[slot]] &&
            !wr_oldest_r[wr_next_r[slot]] && wr_id_r[wr_next_r[slot]] == wr_id_r[slot] &&
            wr_age_r[wr_next_r[slot]] > wr_age_r[slot]))
          tables_sound = 1'b0;
      end
      if (rd_valid_r[slot]) begin
        rd_ages[rd_age_r[slot]] = 1'b1;
        if (!rd_newest_r[slot] && !(rd_valid_r[rd_next_r[slot]] &&
            !rd_oldest_r[rd_next_r[slot]] && rd_id_r[rd_next_r[slot]] == rd_id_r[slot] &&
            rd_age_r[rd_next_r[slot]] > rd_age_r[slot]))
          tables_sound = 1'b0;
      end
    end
    if (!wr_freed_r && wr_ages != slot_mask_t'((65'd1 << wr_used_r) - 1'b1))
      tables_sound = 1'b0;
    if (!rd_freed_r && rd_ages != slot_mask_t'((65'd1 << rd_used_r) - 1'b1))
      tables_sound = 1'b0;
  end

  a_tables_sound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tables_sound);

  logic r_beat_owed;

  always_comb begin
    r_beat_owed = 1'b1;
    for (int slot = 0; slot < int'(MAX_OUTSTANDING); slot++) begin
      if (rd_target[slot] && rd_left_r[slot] == '0) r_beat_owed = 1'b0;
    end
  end

  a_r_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_beat_r && !rd_beat_last_r |-> r_beat_owed);
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_push |-> i_aw_ready) and (o_w_push |-> i_w_ready) and (o_ar_push |-> i_ar_ready));
  a_empty_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_empty_r |-> !wr_busy) and (rd_empty_r |-> !rd_busy));
  a_aw_after_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_take && wr_drain_r |-> i_failed && !wr_busy);
  a_ar_after_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_take && rd_drain_r |-> i_failed && !rd_busy);
`endif

endmodule
