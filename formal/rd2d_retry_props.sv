module rd2d_retry_props
  import rd2d_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SEQ_BITS = 3,
    parameter int unsigned CHAN_LAT = 2,
    parameter int unsigned TIMER_MAX = 6,
    parameter int unsigned PROGRESS_BOUND = 20
) (
    input logic                   i_clk,
    input logic                   i_x32,
    input logic       [     15:0] i_replay_timer,
    input logic       [      3:0] i_timer_retrain,
    input logic                   i_pack_valid,
    input logic                   i_go_down,
    input logic                   i_go_up,
    input logic                   i_link_reset,
    input logic       [      1:0] i_fwd_fault,
    input logic       [      1:0] i_rev_fault,
    input flit_kind_e             i_junk_kind,
    input logic       [SEQ_W-1:0] i_junk_seq,
    input logic       [SEQ_W-1:0] i_junk_ack,
    input logic                   i_junk_nak
);

  localparam int unsigned GHOST_W = SEQ_BITS + 2;
  localparam int unsigned STALL_W = 8;
  localparam logic [SEQ_BITS-1:0] SEQ_LAST = '1;

  typedef logic [GHOST_W-1:0] ghost_t;
  typedef logic [SEQ_BITS-1:0] seq_t;

  typedef enum logic [1:0] {
    FAULT_NONE = 2'd0,
    FAULT_LOST = 2'd1,
    FAULT_CRC  = 2'd2,
    FAULT_DROP = 2'd3
  } fault_e;

  typedef struct packed {
    logic valid;
    flit_kind_e kind;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] ack;
    logic nak;
    ghost_t ghost;
  } line_flit_t;

  // reset and held choices
  logic started_r = 1'b0;
  logic rst_n;
  logic x32_r;
  logic [15:0] replay_timer_r;
  logic [3:0] timer_retrain_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    x32_r <= i_x32;
    replay_timer_r <= i_replay_timer;
    timer_retrain_r <= i_timer_retrain;
  end

  assign rst_n = started_r;

  always @(posedge i_clk) begin
    assume (i_replay_timer != '0 && i_replay_timer <= 16'(TIMER_MAX));
    if (started_r) begin
      assume (i_x32 == x32_r);
      assume (i_replay_timer == replay_timer_r);
      assume (i_timer_retrain == timer_retrain_r);
    end
  end

  // flit clock enable
  logic phase_r;
  logic flit_en;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign flit_en = !x32_r || phase_r;

  // training state shared by both dies
  logic up_r;
  logic kept_r;
  logic resume_r;
  logic link_reset;
  ll_ctrl_t ll_ctrl;

  assign link_reset = !up_r && i_link_reset;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      up_r <= 1'b0;
      kept_r <= 1'b0;
      resume_r <= 1'b0;
    end else begin
      resume_r <= 1'b0;
      if (up_r) begin
        if (i_go_down) begin
          up_r   <= 1'b0;
          kept_r <= 1'b1;
        end
      end else if (link_reset) begin
        kept_r <= 1'b0;
      end else if (i_go_up) begin
        up_r <= 1'b1;
        resume_r <= kept_r;
      end
    end
  end

  assign ll_ctrl = '{link_reset: link_reset, failed: 1'b0, active: up_r, resume: resume_r};

  // sending die
  ghost_t sent_r;
  logic a_pack_ready;
  flit_kind_e a_kind;
  logic [SEQ_W-1:0] a_seq;
  flit_body_t a_slots;
  logic [SEQ_W-1:0] a_hdr_ack;
  logic a_hdr_nak;
  logic a_chk_valid;
  logic a_chk_crc_ok;
  flit_kind_e a_chk_kind;
  logic [SEQ_W-1:0] a_chk_seq;
  logic [SEQ_W-1:0] a_chk_ack;
  logic a_chk_nak;
  logic a_chk_drop;
  logic a_empty;
  flit_body_t pack_slots;
  logic pack_fire;

  assign pack_slots = flit_body_t'(sent_r);
  assign pack_fire  = flit_en && i_pack_valid && a_pack_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  rd2d_retry #(
      .DEPTH   (DEPTH),
      .SEQ_BITS(SEQ_BITS)
  ) u_a (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flit_en      (flit_en),
      .i_replay_timer (replay_timer_r),
      .i_timer_retrain(timer_retrain_r),
      .i_ll_ctrl      (ll_ctrl),
      .i_pack_valid   (i_pack_valid),
      .i_pack_tags    ('0),
      .i_pack_slots   (pack_slots),
      .o_pack_ready   (a_pack_ready),
      .o_body_kind    (a_kind),
      .o_body_seq     (a_seq),
      .o_body_tags    (),
      .o_body_slots   (a_slots),
      .o_hdr_ack      (a_hdr_ack),
      .o_hdr_nak      (a_hdr_nak),
      .i_chk_valid    (a_chk_valid),
      .i_chk_crc_ok   (a_chk_crc_ok),
      .i_chk_kind     (a_chk_kind),
      .i_chk_seq      (a_chk_seq),
      .i_chk_ack      (a_chk_ack),
      .i_chk_nak      (a_chk_nak),
      .i_chk_drop     (a_chk_drop),
      .i_chk_force    (1'b0),
      .o_chk_accept   (),
      .o_exp_seq      (),
      .o_retrain_req  (),
      .o_empty        (a_empty),
      .o_ev_replay    (),
      .o_ev_timer     ()
  );

  // receiving die, which sends only idle flits
  flit_kind_e b_kind;
  logic [SEQ_W-1:0] b_seq;
  logic [SEQ_W-1:0] b_hdr_ack;
  logic b_hdr_nak;
  logic b_chk_valid;
  logic b_chk_crc_ok;
  flit_kind_e b_chk_kind;
  logic [SEQ_W-1:0] b_chk_seq;
  logic [SEQ_W-1:0] b_chk_ack;
  logic b_chk_nak;
  logic b_chk_drop;
  logic b_accept;
  logic [SEQ_W-1:0] b_exp_seq;

  rd2d_retry #(
      .DEPTH   (DEPTH),
      .SEQ_BITS(SEQ_BITS)
  ) u_b (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_flit_en      (flit_en),
      .i_replay_timer (replay_timer_r),
      .i_timer_retrain(timer_retrain_r),
      .i_ll_ctrl      (ll_ctrl),
      .i_pack_valid   (1'b0),
      .i_pack_tags    ('0),
      .i_pack_slots   ('0),
      .o_pack_ready   (),
      .o_body_kind    (b_kind),
      .o_body_seq     (b_seq),
      .o_body_tags    (),
      .o_body_slots   (),
      .o_hdr_ack      (b_hdr_ack),
      .o_hdr_nak      (b_hdr_nak),
      .i_chk_valid    (b_chk_valid),
      .i_chk_crc_ok   (b_chk_crc_ok),
      .i_chk_kind     (b_chk_kind),
      .i_chk_seq      (b_chk_seq),
      .i_chk_ack      (b_chk_ack),
      .i_chk_nak      (b_chk_nak),
      .i_chk_drop     (b_chk_drop),
      .i_chk_force    (1'b0),
      .o_chk_accept   (b_accept),
      .o_exp_seq      (b_exp_seq),
      .o_retrain_req  (),
      .o_empty        (),
      .o_ev_replay    (),
      .o_ev_timer     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // lossy channels in both directions
  line_flit_t fwd_in;
  line_flit_t rev_in;
  line_flit_t fwd_pipe_r[CHAN_LAT];
  line_flit_t rev_pipe_r[CHAN_LAT];
  line_flit_t fwd_out;
  line_flit_t rev_out;

  assign fwd_in = '{
          valid: flit_en && up_r,
          kind: a_kind,
          seq: a_seq,
          ack: a_hdr_ack,
          nak: a_hdr_nak,
          ghost: a_slots[0][GHOST_W-1:0]
      };
  assign rev_in = '{
          valid: flit_en && up_r,
          kind: b_kind,
          seq: b_seq,
          ack: b_hdr_ack,
          nak: b_hdr_nak,
          ghost: '0
      };

  always_ff @(posedge i_clk) begin
    if (!rst_n || !up_r) begin
      for (int k = 0; k < CHAN_LAT; k++) begin
        fwd_pipe_r[k].valid <= 1'b0;
        rev_pipe_r[k].valid <= 1'b0;
      end
    end else begin
      fwd_pipe_r[0] <= fwd_in;
      rev_pipe_r[0] <= rev_in;
      for (int k = 1; k < CHAN_LAT; k++) begin
        fwd_pipe_r[k] <= fwd_pipe_r[k-1];
        rev_pipe_r[k] <= rev_pipe_r[k-1];
      end
    end
  end

  assign fwd_out = fwd_pipe_r[CHAN_LAT-1];
  assign rev_out = rev_pipe_r[CHAN_LAT-1];

  // a flit with a bad crc arrives with arbitrary header fields
  assign b_chk_valid  = fwd_out.valid && i_fwd_fault != FAULT_LOST;
  assign b_chk_crc_ok = i_fwd_fault != FAULT_CRC;
  assign b_chk_drop   = i_fwd_fault == FAULT_DROP;
  assign b_chk_kind   = b_chk_crc_ok ? fwd_out.kind : i_junk_kind;
  assign b_chk_seq    = b_chk_crc_ok ? fwd_out.seq : i_junk_seq;
  assign b_chk_ack    = b_chk_crc_ok ? fwd_out.ack : i_junk_ack;
  assign b_chk_nak    = b_chk_crc_ok ? fwd_out.nak : i_junk_nak;

  assign a_chk_valid  = rev_out.valid && i_rev_fault != FAULT_LOST;
  assign a_chk_crc_ok = i_rev_fault != FAULT_CRC;
  assign a_chk_drop   = i_rev_fault == FAULT_DROP;
  assign a_chk_kind   = a_chk_crc_ok ? rev_out.kind : i_junk_kind;
  assign a_chk_seq    = a_chk_crc_ok ? rev_out.seq : i_junk_seq;
  assign a_chk_ack    = a_chk_crc_ok ? rev_out.ack : i_junk_ack;
  assign a_chk_nak    = a_chk_crc_ok ? rev_out.nak : i_junk_nak;

  // ghost message numbers
  ghost_t delivered_r;
  ghost_t freed_r;
  seq_t   acked_seen_r;
  seq_t   acked_step;
  ghost_t freed;

  assign acked_step = u_a.acked_r - acked_seen_r;
  assign freed = freed_r + GHOST_W'(acked_step);

  always_ff @(posedge i_clk) begin
    if (!rst_n || link_reset) begin
      sent_r <= '0;
      delivered_r <= '0;
      freed_r <= '0;
      acked_seen_r <= SEQ_LAST;
    end else begin
      sent_r <= sent_r + GHOST_W'(pack_fire);
      delivered_r <= delivered_r + GHOST_W'(b_accept);
      freed_r <= freed;
      acked_seen_r <= u_a.acked_r;
    end
  end

  // progress once the channels stop losing flits
  logic fault;
  logic [STALL_W-1:0] stall_r;

  assign fault = !up_r || resume_r || (fwd_out.valid && i_fwd_fault != FAULT_NONE) ||
      (rev_out.valid && i_rev_fault != FAULT_NONE);

  always_ff @(posedge i_clk) begin
    if (!rst_n || fault || a_empty || acked_step != '0) begin
      stall_r <= '0;
    end else if (stall_r != '1) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // properties
  ghost_t window;
  ghost_t line_age;
  ghost_t unfreed_delivered;
  ghost_t undelivered;

  assign window = sent_r - freed;
  assign line_age = sent_r - fwd_in.ghost;
  assign unfreed_delivered = delivered_r - freed;
  assign undelivered = sent_r - delivered_r;

  always @(posedge i_clk) begin
    if (rst_n && !link_reset) begin
      if (b_accept) begin
        assert (fwd_out.ghost == delivered_r);
      end
      if (fwd_in.valid && fwd_in.kind inside {KIND_DATA, KIND_REPLAY}) begin
        assert (fwd_in.seq[SEQ_BITS-1:0] == fwd_in.ghost[SEQ_BITS-1:0]);
        assert (line_age >= ghost_t'(1) && line_age <= ghost_t'(DEPTH));
      end
      assert (undelivered <= ghost_t'(DEPTH));
      assert (unfreed_delivered <= ghost_t'(DEPTH));
      assert (window <= ghost_t'(DEPTH));
      assert (32'(u_a.count_r) == 32'(window));
      assert (a_empty == (window == '0));
      assert (b_exp_seq[SEQ_BITS-1:0] == delivered_r[SEQ_BITS-1:0]);
      assert (seq_t'(b_hdr_ack) == seq_t'(b_exp_seq - 1'b1));
      assert (32'(stall_r) <= PROGRESS_BOUND);
    end
  end

endmodule
