module rd2d_sideband_engine
  import rd2d_pkg::*;
#(
    parameter int unsigned CRYPTO = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_timeout,

    // serial link
    output logic      o_tx_valid,
    output sb_frame_t o_tx_frame,
    input  logic      i_tx_ready,
    output logic      o_tx_abort,
    input  logic      i_rx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the crc field was checked by the receiver
    input  sb_frame_t i_rx_frame,
    /* verilator lint_on UNUSEDSIGNAL */

    // messages from the link side
    input  logic    i_lmsg_valid,
    input  sb_msg_t i_lmsg,
    output logic    o_lmsg_full,

    // void of what the link side handed over before its reset
    input logic i_void,

    // messages and partner_new events to the link side
    output logic    o_rmsg_valid,
    output logic    o_rmsg_new,
    output sb_msg_t o_rmsg,
    input  logic    i_rmsg_ready,

    // remote register access
    input  logic            i_rra_valid,
    input  rra_req_t        i_rra_req,
    output logic            o_rra_ready,
    output logic            o_rra_rsp_valid,
    output rra_rsp_t        o_rra_rsp,
    output logic            o_rri_valid,
    output rra_req_t        o_rri_req,
    input  logic            i_rri_rsp_valid,
    input  logic     [31:0] i_rri_rdata,

    output logic        o_sb_up,
    output logic [31:0] o_cnt_retx
);

  localparam int unsigned QUIET_CYCLES = 1024;
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned RRA_WAIT_W = 20;
  localparam int unsigned TIMER_W = 16;

  typedef enum logic [1:0] {
    SS_QUIET = 2'd0,
    SS_QUERY = 2'd1,
    SS_HELLO = 2'd2,
    SS_UP    = 2'd3
  } session_e;

  typedef enum logic [1:0] {
    SRC_MGMT = 2'd0,
    SRC_LINK = 2'd1,
    SRC_RRA  = 2'd2,
    SRC_VOID = 2'd3
  } out_src_e;

  function automatic logic is_train_code(input logic [SB_CODE_W-1:0] code);
    is_train_code = (code >= SBM_CAPS) && (code <= SBM_MAP1_ECHO);
    // a build without the crypto units leaves these codes unanswered
    if (CRYPTO != 0 && (code == SBM_CRYPT || code == SBM_CTR)) begin
      is_train_code = 1'b1;
    end
  endfunction

  function automatic logic is_reg_code(input logic [SB_CODE_W-1:0] code);
    is_reg_code = (code == SBM_REG_READ) || (code == SBM_REG_WRITE);
  endfunction

  // session state
  session_e                    phase_r;
  logic     [     QUIET_W-1:0] quiet_r;
  logic     [SB_SESSION_W-1:0] tx_session_r;
  logic     [SB_SESSION_W-1:0] rx_session_r;
  logic                        rx_valid_r;
  logic                        tx_seq_r;
  logic                        exp_seq_r;
  logic                        new_pend_r;

  // outstanding request
  logic                        out_valid_r;
  out_src_e                    out_src_r;
  logic     [   SB_CODE_W-1:0] out_code_r;
  logic     [SB_PAYLOAD_W-1:0] out_payload_r;
  logic                        out_sent_r;
  logic                        out_orphan_r;
  logic     [     TIMER_W-1:0] timer_r;
  logic                        wire_link_r;

  // stored and pending reply
  logic                        stored_valid_r;
  logic                        stored_seq_r;
  logic     [   SB_CODE_W-1:0] stored_code_r;
  logic     [SB_PAYLOAD_W-1:0] stored_payload_r;
  logic                        reply_valid_r;
  logic                        reply_seq_r;
  logic     [   SB_CODE_W-1:0] reply_code_r;
  logic     [SB_PAYLOAD_W-1:0] reply_payload_r;

  // link-side and register-side holding
  logic                        lmsg_valid_r;
  sb_msg_t                     lmsg_r;
  logic                        rmsg_valid_r;
  logic                        rmsg_new_r;
  sb_msg_t                     rmsg_r;
  logic                        rri_valid_r;
  logic                        rri_pend_r;
  logic                        rri_seq_r;
  rra_req_t                    rri_req_r;
  logic                        rra_busy_r;
  logic                        rra_queued_r;
  rra_req_t                    rra_req_r;
  logic     [  RRA_WAIT_W-1:0] rra_wait_r;
  logic                        rra_rsp_valid_r;
  rra_rsp_t                    rra_rsp_r;
  logic     [            31:0] cnt_retx_r;

  logic                        sb_up;
  logic                        send_reply;
  logic                        send_request;
  logic                        timer_expired;
  logic                        take_lmsg;
  logic                        drop_lmsg;
  logic                        take_rra;
  logic                        rra_expired;
  logic     [SB_PAYLOAD_W-1:0] rra_payload;

  // received frame decode
  logic                        rx_req;
  logic                        rx_rsp;
  logic     [   SB_CODE_W-1:0] rx_code;
  logic     [SB_PAYLOAD_W-1:0] rx_payload;
  logic                        rx_hello_new;
  logic                        rx_new_req;
  logic                        rx_dup_req;
  logic                        rx_known;
  logic                        rx_take_void;
  logic                        rx_take_train;
  logic                        rx_take_reg;
  logic                        rx_rsp_match;

  assign sb_up = (phase_r == SS_UP) && rx_valid_r;

  assign rx_req = i_rx_valid && !i_rx_frame.ack;
  assign rx_rsp = i_rx_valid && i_rx_frame.ack;
  assign rx_code = i_rx_frame.code;
  assign rx_payload = i_rx_frame.payload;

  assign rx_hello_new = rx_req && (rx_code == SBM_HELLO)
                     && (!rx_valid_r || rx_payload[SB_SESSION_W-1:0] != rx_session_r);

  assign rx_known = is_train_code(rx_code) || is_reg_code(rx_code) || (rx_code == SBM_VOID);
  assign rx_new_req = rx_req && rx_valid_r && rx_known && (i_rx_frame.seq == exp_seq_r);
  assign rx_dup_req = rx_req && rx_valid_r && rx_known && (i_rx_frame.seq != exp_seq_r);

  // a new request is taken only when its consumer can hold it, else the sender retries
  assign rx_take_train = rx_new_req && is_train_code(rx_code) && !new_pend_r && !rmsg_valid_r;
  assign rx_take_reg = rx_new_req && is_reg_code(rx_code) && !rri_pend_r;
  assign rx_take_void = rx_new_req && (rx_code == SBM_VOID);

  always_comb begin
    rx_rsp_match = 1'b0;
    if (rx_rsp && out_valid_r && out_src_r == SRC_VOID) begin
      // a partner that took the replaced request answers with its stored reply
      rx_rsp_match = (rx_code == SBM_VOID || rx_code == out_code_r)
                  && (i_rx_frame.seq == tx_seq_r);
    end else if (rx_rsp && out_valid_r) begin
      unique case (out_code_r)
        SBM_SESSION_QUERY: rx_rsp_match = (rx_code == SBM_SESSION_INFO);
        SBM_HELLO:
        rx_rsp_match = (rx_code == SBM_HELLO) && (rx_payload[SB_SESSION_W-1:0] == tx_session_r);
        SBM_REG_READ: rx_rsp_match = (rx_code == SBM_REG_RDATA) && (i_rx_frame.seq == tx_seq_r);
        SBM_REG_WRITE: rx_rsp_match = (rx_code == SBM_REG_WACK) && (i_rx_frame.seq == tx_seq_r);
        default: rx_rsp_match = (rx_code == out_code_r) && (i_rx_frame.seq == tx_seq_r);
      endcase
    end
  end

  // transmit arbitration, replies first
  assign timer_expired = out_sent_r && (timer_r >= i_timeout);
  assign send_reply = i_tx_ready && reply_valid_r;
  assign send_request = i_tx_ready && !reply_valid_r && out_valid_r && (!out_sent_r || timer_expired)
                     && !(i_void && out_src_r == SRC_LINK);

  always_comb begin
    o_tx_frame = '0;
    if (reply_valid_r) begin
      o_tx_frame.ack     = 1'b1;
      o_tx_frame.seq     = reply_seq_r;
      o_tx_frame.code    = reply_code_r;
      o_tx_frame.payload = reply_payload_r;
    end else begin
      o_tx_frame.ack     = 1'b0;
      o_tx_frame.seq     = (out_src_r == SRC_MGMT) ? 1'b0 : tx_seq_r;
      o_tx_frame.code    = (out_src_r == SRC_VOID) ? SBM_VOID : out_code_r;
      o_tx_frame.payload = out_payload_r;

      // the need flag follows the receive session on every copy
      if (out_code_r == SBM_HELLO) begin
        o_tx_frame.payload[SB_SESSION_W] = !rx_valid_r;
      end
    end
  end

  assign o_tx_valid = send_reply || send_request;
  assign o_tx_abort = i_void && wire_link_r;

  // request sources
  assign drop_lmsg = lmsg_valid_r && !sb_up;
  assign take_rra = rra_queued_r && sb_up && !out_valid_r && !rx_hello_new;
  assign take_lmsg = lmsg_valid_r && sb_up && !out_valid_r && !rx_hello_new && !rra_queued_r
                   && !i_void;
  assign rra_expired = rra_busy_r && (rra_wait_r >= {i_timeout, 4'b0});
  assign rra_payload = rra_req_r.write ? SB_PAYLOAD_W'({rra_req_r.wdata, rra_req_r.addr})
                                       : SB_PAYLOAD_W'(rra_req_r.addr);

  // session and request state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= SS_QUIET;
      quiet_r        <= '0;
      tx_session_r   <= '0;
      rx_session_r   <= '0;
      rx_valid_r     <= 1'b0;
      tx_seq_r       <= 1'b0;
      exp_seq_r      <= 1'b0;
      new_pend_r     <= 1'b0;
      out_valid_r    <= 1'b0;
      out_src_r      <= SRC_MGMT;
      out_code_r     <= '0;
      out_sent_r     <= 1'b0;
      out_orphan_r   <= 1'b0;
      timer_r        <= '0;
      wire_link_r    <= 1'b0;
      stored_valid_r <= 1'b0;
      reply_valid_r  <= 1'b0;
      cnt_retx_r     <= '0;
    end else begin

      // timer runs while the wire is idle after a request
      if (send_request) begin
        timer_r    <= '0;
        out_sent_r <= 1'b1;
        if (out_sent_r) begin
          cnt_retx_r <= cnt_retx_r + 1'b1;
        end
      end else if (i_tx_ready && out_sent_r && timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end

      if (send_reply) begin
        reply_valid_r <= 1'b0;
      end

      // link request on the wire, for an abort
      if (send_reply || send_request) begin
        wire_link_r <= send_request && out_src_r == SRC_LINK;
      end

      // quiet after reset lets replies to the previous incarnation drain
      if (phase_r == SS_QUIET) begin
        quiet_r <= quiet_r + 1'b1;
        if (quiet_r == QUIET_W'(QUIET_CYCLES - 1)) begin
          phase_r       <= SS_QUERY;
          out_valid_r   <= 1'b1;
          out_src_r     <= SRC_MGMT;
          out_code_r    <= SBM_SESSION_QUERY;
          out_payload_r <= '0;
          out_sent_r    <= 1'b0;
        end
      end

      // new outstanding requests
      if (take_lmsg) begin
        out_valid_r   <= 1'b1;
        out_src_r     <= SRC_LINK;
        out_code_r    <= lmsg_r.code;
        out_payload_r <= lmsg_r.payload;
        out_sent_r    <= 1'b0;
        out_orphan_r  <= 1'b0;
      end else if (take_rra) begin
        out_valid_r   <= 1'b1;
        out_src_r     <= SRC_RRA;
        out_code_r    <= rra_req_r.write ? SBM_REG_WRITE : SBM_REG_READ;
        out_payload_r <= rra_payload;
        out_sent_r    <= 1'b0;
        out_orphan_r  <= 1'b0;
      end

      if (rra_expired && out_src_r == SRC_RRA) begin
        out_orphan_r <= 1'b1;
      end

      // drop an unsent link request abandoned at a link-domain reset, void a sent one
      if (i_void && out_valid_r && out_src_r == SRC_LINK && !rx_rsp_match) begin
        if (out_sent_r) begin
          out_src_r     <= SRC_VOID;
          out_payload_r <= '0;
          out_sent_r    <= 1'b0;
        end else begin
          out_valid_r <= 1'b0;
        end
      end

      // received requests
      if (rx_req && rx_code == SBM_SESSION_QUERY) begin
        reply_valid_r   <= 1'b1;
        reply_seq_r     <= 1'b0;
        reply_code_r    <= SBM_SESSION_INFO;
        reply_payload_r <= SB_PAYLOAD_W'({rx_valid_r, rx_session_r});
      end

      if (rx_req && rx_code == SBM_HELLO) begin
        reply_valid_r   <= 1'b1;
        reply_seq_r     <= 1'b0;
        reply_code_r    <= SBM_HELLO;
        reply_payload_r <= SB_PAYLOAD_W'(rx_payload[SB_SESSION_W-1:0]);
      end

      if (rx_hello_new) begin
        rx_session_r   <= rx_payload[SB_SESSION_W-1:0];
        rx_valid_r     <= 1'b1;
        exp_seq_r      <= 1'b0;
        stored_valid_r <= 1'b0;
        new_pend_r     <= 1'b1;

        // the partner lost its receive state, so announce again from seq 0
        if (rx_payload[SB_SESSION_W] && phase_r == SS_UP) begin
          phase_r       <= SS_QUERY;
          out_valid_r   <= 1'b1;
          out_src_r     <= SRC_MGMT;
          out_code_r    <= SBM_SESSION_QUERY;
          out_payload_r <= '0;
          out_sent_r    <= 1'b0;
          tx_seq_r      <= 1'b0;
        end
      end

      if (rx_take_train || rx_take_void) begin
        exp_seq_r        <= !exp_seq_r;
        stored_valid_r   <= 1'b1;
        stored_seq_r     <= i_rx_frame.seq;
        stored_code_r    <= rx_code;
        stored_payload_r <= '0;
        reply_valid_r    <= 1'b1;
        reply_seq_r      <= i_rx_frame.seq;
        reply_code_r     <= rx_code;
        reply_payload_r  <= '0;
      end

      // a register request is answered once the register file has replied
      if (rx_take_reg) begin
        exp_seq_r      <= !exp_seq_r;
        stored_valid_r <= 1'b0;
      end

      if (rri_pend_r && i_rri_rsp_valid && !rx_hello_new) begin
        stored_valid_r   <= 1'b1;
        stored_seq_r     <= rri_seq_r;
        stored_code_r    <= rri_req_r.write ? SBM_REG_WACK : SBM_REG_RDATA;
        stored_payload_r <= rri_req_r.write ? '0 : SB_PAYLOAD_W'(i_rri_rdata);
        reply_valid_r    <= 1'b1;
        reply_seq_r      <= rri_seq_r;
        reply_code_r     <= rri_req_r.write ? SBM_REG_WACK : SBM_REG_RDATA;
        reply_payload_r  <= rri_req_r.write ? '0 : SB_PAYLOAD_W'(i_rri_rdata);
      end

      if (rx_dup_req && stored_valid_r && stored_seq_r == i_rx_frame.seq && !rx_hello_new) begin
        reply_valid_r   <= 1'b1;
        reply_seq_r     <= stored_seq_r;
        reply_code_r    <= stored_code_r;
        reply_payload_r <= stored_payload_r;
      end

      // received replies
      if (rx_rsp_match) begin
        unique case (out_code_r)
          SBM_SESSION_QUERY: begin
            phase_r       <= SS_HELLO;
            tx_session_r  <= rx_payload[SB_SESSION_W-1:0] + 1'b1;
            out_code_r    <= SBM_HELLO;
            out_payload_r <= SB_PAYLOAD_W'(rx_payload[SB_SESSION_W-1:0] + 1'b1);
            out_sent_r    <= 1'b0;
          end
          SBM_HELLO: begin
            phase_r     <= SS_UP;
            out_valid_r <= 1'b0;
            tx_seq_r    <= 1'b0;
          end
          default: begin
            out_valid_r <= 1'b0;
            tx_seq_r    <= !tx_seq_r;
          end
        endcase
      end

      if (new_pend_r && !rmsg_valid_r) begin
        new_pend_r <= 1'b0;
      end
    end
  end

  // link-side message holding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lmsg_valid_r <= 1'b0;
    end else if (i_void) begin
      lmsg_valid_r <= 1'b0;
    end else if (i_lmsg_valid) begin
      lmsg_valid_r <= 1'b1;
    end else if (take_lmsg || drop_lmsg) begin
      lmsg_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lmsg_valid) begin
      lmsg_r <= i_lmsg;
    end
  end

  assign o_lmsg_full = lmsg_valid_r;

  // messages towards the link side, partner_new ahead of the new session's first message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmsg_valid_r <= 1'b0;
      rmsg_new_r   <= 1'b0;
    end else if (rmsg_valid_r) begin
      if (i_rmsg_ready) begin
        rmsg_valid_r <= 1'b0;
      end else if (rx_hello_new && !rmsg_new_r) begin
        rmsg_valid_r <= 1'b0;
      end
    end else if (new_pend_r) begin
      rmsg_valid_r <= 1'b1;
      rmsg_new_r   <= 1'b1;
    end else if (rx_take_train) begin
      rmsg_valid_r <= 1'b1;
      rmsg_new_r   <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rmsg_valid_r && !new_pend_r && rx_take_train) begin
      rmsg_r.code    <= rx_code;
      rmsg_r.payload <= rx_payload;
    end
  end

  assign o_rmsg_valid = rmsg_valid_r;
  assign o_rmsg_new = rmsg_new_r;
  assign o_rmsg = rmsg_r;

  // partner's register requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rri_valid_r <= 1'b0;
      rri_pend_r  <= 1'b0;
    end else begin
      rri_valid_r <= rx_take_reg;
      if (rx_take_reg) begin
        rri_pend_r <= 1'b1;
      end else if (i_rri_rsp_valid || rx_hello_new) begin
        rri_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_take_reg) begin
      rri_seq_r       <= i_rx_frame.seq;
      rri_req_r.write <= (rx_code == SBM_REG_WRITE);
      rri_req_r.addr  <= rx_payload[APB_ADDR_W-1:0];
      rri_req_r.wdata <= rx_payload[APB_ADDR_W+:32];
    end
  end

  assign o_rri_valid = rri_valid_r;
  assign o_rri_req   = rri_req_r;

  // local register requests to the partner
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rra_busy_r      <= 1'b0;
      rra_queued_r    <= 1'b0;
      rra_wait_r      <= '0;
      rra_rsp_valid_r <= 1'b0;
    end else begin
      rra_rsp_valid_r <= 1'b0;
      if (i_rra_valid && o_rra_ready) begin
        rra_busy_r   <= 1'b1;
        rra_queued_r <= 1'b1;
        rra_wait_r   <= '0;
      end else if (rra_busy_r) begin
        rra_wait_r <= rra_wait_r + 1'b1;
        if (take_rra) begin
          rra_queued_r <= 1'b0;
        end

        if (rx_rsp_match && out_src_r == SRC_RRA && !out_orphan_r) begin
          rra_busy_r      <= 1'b0;
          rra_rsp_valid_r <= 1'b1;
          rra_rsp_r       <= '{timeout: 1'b0, error: 1'b0, rdata: rx_payload[31:0]};
        end else if (rx_hello_new && rx_payload[SB_SESSION_W] && phase_r == SS_UP
                     && out_valid_r && out_src_r == SRC_RRA) begin
          rra_busy_r      <= 1'b0;
          rra_rsp_valid_r <= 1'b1;
          rra_rsp_r       <= '{timeout: 1'b0, error: 1'b1, rdata: '0};
        end else if (rra_queued_r && !sb_up) begin
          rra_busy_r      <= 1'b0;
          rra_queued_r    <= 1'b0;
          rra_rsp_valid_r <= 1'b1;
          rra_rsp_r       <= '{timeout: 1'b0, error: 1'b1, rdata: '0};
        end else if (rra_expired) begin
          rra_busy_r      <= 1'b0;
          rra_queued_r    <= 1'b0;
          rra_rsp_valid_r <= 1'b1;
          rra_rsp_r       <= '{timeout: 1'b1, error: 1'b0, rdata: '0};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rra_valid && o_rra_ready) begin
      rra_req_r <= i_rra_req;
    end
  end

  assign o_rra_ready = !rra_busy_r && !(out_valid_r && out_src_r == SRC_RRA);
  assign o_rra_rsp_valid = rra_rsp_valid_r;
  assign o_rra_rsp = rra_rsp_r;

  assign o_sb_up = sb_up;
  assign o_cnt_retx = cnt_retx_r;

  // assertions
`ifndef SYNTHESIS
  a_one_frame_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_reply && send_request));
  a_no_lmsg_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lmsg_valid |-> !lmsg_valid_r);
  a_hello_out_mgmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && (out_code_r == SBM_HELLO || out_code_r == SBM_SESSION_QUERY) |-> out_src_r == SRC_MGMT);
  a_up_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == SS_UP && out_valid_r |-> out_src_r != SRC_MGMT);
  a_rra_error_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rra_queued_r && !sb_up |=> !rra_queued_r && o_rra_rsp_valid && o_rra_rsp.error);
  a_void_no_link_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_void |-> !(send_request && out_src_r == SRC_LINK));
  a_void_clears_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_void |=> !lmsg_valid_r && !(out_valid_r && out_src_r == SRC_LINK));
  a_void_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && out_src_r == SRC_VOID |-> out_payload_r == '0);
  a_rri_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_take_reg |-> !rri_pend_r);
`endif

endmodule
