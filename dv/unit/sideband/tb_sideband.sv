`timescale 1ns / 1ps

`ifndef RD2D_TB_CRYPTO
`define RD2D_TB_CRYPTO 0
`endif

// one direction of the serial wire, with whole-frame drops and single-bit flips
module tb_sideband_wire (
    input  logic i_clk,
    input  logic i_clk_in,
    input  logic i_data_in,
    output logic o_clk_out,
    output logic o_data_out,
    input  int   i_drop_pct,
    input  int   i_flip_pct,
    input  logic i_cut
);

  int   edges;
  int   idle;
  logic clk_prev;
  logic drop_frame;
  int   flip_bit;
  int   drops;
  int   flips;

  initial begin
    edges = 0;
    idle = 0;
    clk_prev = 0;
    drop_frame = 0;
    flip_bit = -1;
    drops = 0;
    flips = 0;
  end

  always @(posedge i_clk) begin
    clk_prev <= i_clk_in;
    if (i_clk_in && !clk_prev) begin
      if (edges == 0) begin
        drop_frame = ($urandom_range(99) < i_drop_pct) || i_cut;
        flip_bit   = ($urandom_range(99) < i_flip_pct) ? $urandom_range(63) : -1;
        if (drop_frame) drops++;
        else if (flip_bit >= 0) flips++;
      end
      edges <= edges + 1;
      idle  <= 0;
    end else begin
      idle <= idle + 1;
      if (idle > 20) edges <= 0;
    end
  end

  assign o_clk_out  = drop_frame ? 1'b0 : i_clk_in;
  assign o_data_out = i_data_in ^ (edges == flip_bit);

endmodule

module tb_sideband;
  import rd2d_pkg::*;

  localparam int unsigned MSGS = 60;
  localparam int unsigned TIMEOUT = 1024;

  // clocks and resets per die
  logic [1:0] sb_clk;
  logic [1:0] link_clk;
  logic [1:0] sb_rst_n;
  logic [1:0] link_rst_n;

  initial begin
    sb_clk   = '0;
    link_clk = '0;
  end
  always #3.75 sb_clk[0] = !sb_clk[0];
  always #3.77 sb_clk[1] = !sb_clk[1];
  always #0.94 link_clk[0] = !link_clk[0];
  always #1.41 link_clk[1] = !link_clk[1];

  // dut ports
  logic [1:0] tx_clk;
  logic [1:0] tx_data;
  logic [1:0] rx_clk;
  logic [1:0] rx_data;
  logic [1:0] sb_up;
  logic [1:0][31:0] cnt_retx;
  logic [1:0] rra_valid;
  rra_req_t [1:0] rra_req;
  logic [1:0] rra_ready;
  logic [1:0] rra_rsp_valid;
  rra_rsp_t [1:0] rra_rsp;
  logic [1:0] rri_valid;
  rra_req_t [1:0] rri_req;
  logic [1:0] rri_rsp_valid;
  logic [1:0][31:0] rri_rdata;
  logic [1:0] msg_in_valid;
  sb_msg_t [1:0] msg_in;
  logic [1:0] msg_in_ready;
  logic [1:0] msg_out_valid;
  sb_msg_t [1:0] msg_out;
  logic [1:0] msg_out_ready;
  logic [1:0] link_up;
  logic [1:0] partner_new;

  int drop_pct;
  int flip_pct;
  logic [1:0] cut;

  for (genvar die = 0; die < 2; die++) begin : g_die
    rd2d_sideband #(
        .CRYPTO(`RD2D_TB_CRYPTO)
    ) u_dut (
        .i_sb_clk       (sb_clk[die]),
        .i_sb_rst_n     (sb_rst_n[die]),
        .i_link_clk     (link_clk[die]),
        .i_link_rst_n   (link_rst_n[die]),
        .o_sb_tx_clk    (tx_clk[die]),
        .o_sb_tx_data   (tx_data[die]),
        .i_sb_rx_clk    (rx_clk[die]),
        .i_sb_rx_data   (rx_data[die]),
        .i_timeout      (16'(TIMEOUT)),
        .o_sb_up        (sb_up[die]),
        .o_cnt_retx     (cnt_retx[die]),
        .i_rra_valid    (rra_valid[die]),
        .i_rra_req      (rra_req[die]),
        .o_rra_ready    (rra_ready[die]),
        .o_rra_rsp_valid(rra_rsp_valid[die]),
        .o_rra_rsp      (rra_rsp[die]),
        .o_rri_valid    (rri_valid[die]),
        .o_rri_req      (rri_req[die]),
        .i_rri_rsp_valid(rri_rsp_valid[die]),
        .i_rri_rdata    (rri_rdata[die]),
        .i_msg_valid    (msg_in_valid[die]),
        .i_msg          (msg_in[die]),
        .o_msg_ready    (msg_in_ready[die]),
        .o_msg_valid    (msg_out_valid[die]),
        .o_msg          (msg_out[die]),
        .i_msg_ready    (msg_out_ready[die]),
        .o_link_up      (link_up[die]),
        .o_partner_new  (partner_new[die])
    );

    tb_sideband_wire u_wire (
        .i_clk     (sb_clk[die]),
        .i_clk_in  (tx_clk[die]),
        .i_data_in (tx_data[die]),
        .o_clk_out (rx_clk[1-die]),
        .o_data_out(rx_data[1-die]),
        .i_drop_pct(drop_pct),
        .i_flip_pct(flip_pct),
        .i_cut     (cut[die])
    );
  end

  // link-side senders and receivers; payload carries a running number per die
  int sent_count[2];
  int last_rx[2];
  int rx_count[2];
  int gaps[2];
  bit loss_allowed[2];
  int partner_new_count[2];
  int quota;
  int epoch[2];
  int last_epoch[2];

  // a directed message waits in send_msg while send_pending is set; every delivery is logged
  bit send_pending[2];
  sb_msg_t send_msg[2];
  int rx_log_number[2][$];
  realtime rx_log_time[2][$];

  // +codes=bond adds the bonded build's map codes and +codes=crypto also the two codes of the
  // crypto build, and each message's code is then checked
  int unsigned code_span;
  bit check_codes;
  logic [SB_CODE_W-1:0] sent_code[2][logic [39:0]];
  int code_count[2][16];

  initial begin
    check_codes = $test$plusargs("codes=bond") || $test$plusargs("codes=crypto");
    if ($test$plusargs("codes=crypto")) begin
      if (`RD2D_TB_CRYPTO == 0) $fatal(1, "+codes=crypto needs the crypto build of the sideband");
      code_span = SBM_CTR - SBM_CAPS;
    end else begin
      code_span = check_codes ? SBM_MAP1_ECHO - SBM_CAPS : SBM_FAIL - SBM_CAPS;
    end
  end

  for (genvar die = 0; die < 2; die++) begin : g_link
    always @(posedge link_clk[die]) begin
      if (!link_rst_n[die]) begin
        msg_in_valid[die]  <= 1'b0;
        msg_out_ready[die] <= 1'b0;
      end else begin
        msg_out_ready[die] <= ($urandom_range(3) != 0);

        if (msg_in_valid[die] && msg_in_ready[die]) begin
          msg_in_valid[die] <= 1'b0;
          sent_count[die]++;
        end else if (!msg_in_valid[die] && send_pending[die]) begin
          send_pending[die] = 1'b0;
          msg_in_valid[die] <= 1'b1;
          msg_in[die] <= send_msg[die];
        end else if (!msg_in_valid[die] && sent_count[die] < quota && $urandom_range(7) == 0) begin
          logic [SB_CODE_W-1:0] code;
          code = SBM_CAPS + 6'($urandom_range(code_span));
          sent_code[die][{8'(epoch[die]), 32'(sent_count[die] + 1)}] = code;
          msg_in_valid[die] <= 1'b1;
          msg_in[die].code <= code;
          msg_in[die].payload <= {8'(die), 8'(epoch[die]), 32'(sent_count[die] + 1)};
        end

        if (partner_new[die]) begin
          partner_new_count[die]++;
        end

        if (msg_out_valid[die] && msg_out_ready[die]) begin
          int number;
          number = int'(msg_out[die].payload[31:0]);
          if (msg_out[die].payload[47:40] != 8'(1 - die)) begin
            $error("die %0d: message from the wrong die", die);
          end
          if (int'(msg_out[die].payload[39:32]) != last_epoch[die]) begin
            last_epoch[die] = int'(msg_out[die].payload[39:32]);
            last_rx[die] = 0;
          end
          if (number <= last_rx[die]) begin
            $error("die %0d: message %0d after %0d, duplicate or reordered", die, number,
                   last_rx[die]);
          end else if (number != last_rx[die] + 1) begin
            if (!loss_allowed[die]) begin
              $error("die %0d: message %0d after %0d, lost without a reset", die, number,
                     last_rx[die]);
            end
            gaps[die]++;
          end
          if (check_codes) begin
            logic [SB_CODE_W-1:0] expected;
            expected = sent_code[1-die][msg_out[die].payload[39:0]];
            if (msg_out[die].code != expected) begin
              $error("die %0d: message %0d with code %02h, sent with %02h", die, number,
                     msg_out[die].code, expected);
            end else begin
              code_count[die][msg_out[die].code-SBM_CAPS]++;
            end
          end
          if ($test$plusargs("trace")) $display("%0t die %0d took %0d", $time, die, number);
          rx_log_number[die].push_back(number);
          rx_log_time[die].push_back($realtime);
          last_rx[die] = number;
          rx_count[die]++;
        end
      end
    end
  end

  // register file of each die, answering the partner after a random delay
  logic [31:0] regs[2][1024];

  for (genvar die = 0; die < 2; die++) begin : g_regs
    int delay;
    logic pending;
    rra_req_t req;

    always @(posedge sb_clk[die]) begin
      if (!sb_rst_n[die]) begin
        pending <= 1'b0;
        rri_rsp_valid[die] <= 1'b0;
      end else begin
        rri_rsp_valid[die] <= 1'b0;
        if (rri_valid[die]) begin
          if (pending) $error("die %0d: register request while one is open", die);
          pending <= 1'b1;
          req   = rri_req[die];
          delay = $urandom_range(1, 6);
        end else if (pending) begin
          delay--;
          if (delay == 0) begin
            pending <= 1'b0;
            rri_rsp_valid[die] <= 1'b1;
            rri_rdata[die] <= regs[die][req.addr[11:2]];
            if (req.write) regs[die][req.addr[11:2]] = req.wdata;
          end
        end
      end
    end
  end

  // remote access from die 0 to die 1
  task automatic remote(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        output rra_rsp_t rsp);
    @(posedge sb_clk[0]);
    rra_valid[0] <= 1'b1;
    rra_req[0]   <= '{write: write, addr: addr, wdata: wdata};
    do @(posedge sb_clk[0]); while (!rra_ready[0]);
    rra_valid[0] <= 1'b0;
    while (!rra_rsp_valid[0]) @(posedge sb_clk[0]);
    rsp = rra_rsp[0];
  endtask

  int remote_ok;

  task automatic remote_check(input int count);
    rra_rsp_t rsp;
    logic [11:0] addr;
    logic [31:0] value;
    for (int index = 0; index < count; index++) begin
      addr  = {$urandom_range(1023), 2'b00};
      value = $urandom;
      remote(1'b1, addr, value, rsp);
      if (rsp.timeout || rsp.error)
        $error("remote write %0h: timeout %0b error %0b", addr, rsp.timeout, rsp.error);
      remote(1'b0, addr, 32'h0, rsp);
      if (rsp.timeout || rsp.error || rsp.rdata != value) begin
        $error("remote read %0h: got %0h timeout %0b error %0b, expected %0h", addr, rsp.rdata,
               rsp.timeout, rsp.error, value);
      end else begin
        remote_ok++;
      end
    end
  endtask

  task automatic wait_up();
    fork
      begin
        wait (sb_up == 2'b11 && link_up == 2'b11);
      end
      begin
        repeat (200000) @(posedge sb_clk[0]);
        $fatal(1, "sideband did not come up");
      end
    join_any
    disable fork;
  endtask

  // The wait reads a module variable, because Verilator 5.052 dereferences a null pointer when a
  // wait inside a fork reads an argument of the task.
  int traffic_target;

  task automatic wait_traffic(input int target);
    traffic_target = target;
    fork
      begin
        wait (sent_count[0] >= traffic_target && sent_count[1] >= traffic_target
              && last_rx[1] == sent_count[0] && last_rx[0] == sent_count[1]
              && !msg_in_valid[0] && !msg_in_valid[1]);
      end
      begin
        repeat (400000) @(posedge sb_clk[0]);
        $fatal(1, "traffic stalled: sent %0d %0d, last received %0d %0d", sent_count[0],
               sent_count[1], last_rx[1], last_rx[0]);
      end
    join_any
    disable fork;
  endtask

  // frame trace for debugging
  for (genvar die = 0; die < 2; die++) begin : g_trace
    always @(posedge sb_clk[die]) begin
      if ($test$plusargs("trace") && msg_out_valid[die])
        $display(
            "%0t die %0d link valid %0h ready %0b", $time, die, msg_out[die], msg_out_ready[die]
        );
      if ($test$plusargs("trace") && g_die[die].u_dut.rx_valid) begin
        $display("%0t die %0d rx ack %0b seq %0b code %0h payload %0h", $time, die,
                 g_die[die].u_dut.rx_frame.ack, g_die[die].u_dut.rx_frame.seq,
                 g_die[die].u_dut.rx_frame.code, g_die[die].u_dut.rx_frame.payload);
      end
    end
  end


  // outputs in the first cycle after a reset, sampled mid-cycle
  int reset_checks;

  function automatic void expect_output(input bit ok, input string what);
    reset_checks++;
    if (!ok) $error("%s", what);
  endfunction

  task automatic check_sideband_first_cycle(input int die, input bit sb_was_reset,
                                            input logic [31:0] retx_before, input string what);
    @(negedge sb_clk[die]);
    if (sb_was_reset) begin
      expect_output(sb_up[die] === 1'b0, $sformatf(
                    "%s: die %0d o_sb_up %b in the first cycle, expected 0", what, die, sb_up[die]));
      expect_output(cnt_retx[die] === '0, $sformatf(
                    "%s: die %0d o_cnt_retx %0d in the first cycle, expected 0", what, die,
                    cnt_retx[die]));
    end else begin
      expect_output(sb_up[die] === 1'b1, $sformatf(
                    "%s: die %0d o_sb_up %b in the first cycle, expected 1", what, die, sb_up[die]));
      expect_output(cnt_retx[die] === retx_before, $sformatf(
                    "%s: die %0d o_cnt_retx %0d in the first cycle, expected %0d", what, die,
                    cnt_retx[die], retx_before));
    end
    expect_output(rra_rsp_valid[die] === 1'b0 && rri_valid[die] === 1'b0, $sformatf(
                  "%s: die %0d remote-access valid in the first cycle", what, die));
  endtask

  task automatic check_link_first_cycle(input int die, input string what);
    @(negedge link_clk[die]);
    expect_output(
        link_up[die] === 1'b0 && msg_out_valid[die] === 1'b0 && partner_new[die] === 1'b0
        && msg_in_ready[die] === 1'b0, $sformatf(
        "%s: die %0d link side up %b valid %b partner_new %b ready %b in the first cycle, expected 0",
        what, die, link_up[die], msg_out_valid[die], partner_new[die], msg_in_ready[die]));
  endtask

  // resets held for 20 clocks of each domain, released at a clock edge of their own
  task automatic reset_and_check(input int die, input bit sb_reset, input bit link_reset);
    logic [31:0] retx_before;
    string what;
    what = sb_reset && link_reset ? "sideband and link reset" : sb_reset ? "sideband reset"
        : "link reset";
    retx_before = cnt_retx[die];
    @(posedge sb_clk[die]);
    if (sb_reset) sb_rst_n[die] <= 1'b0;
    if (link_reset) link_rst_n[die] <= 1'b0;
    repeat (20) @(posedge sb_clk[die]);
    repeat (20) @(posedge link_clk[die]);
    fork
      begin
        if (sb_reset) begin
          @(posedge sb_clk[die]);
          sb_rst_n[die] <= 1'b1;
          check_sideband_first_cycle(die, 1'b1, retx_before, what);
        end
      end
      begin
        if (link_reset) begin
          repeat ($urandom_range(8)) @(posedge link_clk[die]);
          @(posedge link_clk[die]);
          link_rst_n[die] <= 1'b1;
          fork
            check_link_first_cycle(die, what);
            if (!sb_reset) check_sideband_first_cycle(die, 1'b0, retx_before, what);
          join
        end
      end
    join
  endtask

  task automatic test_reset_reads();
    int limit;
    loss_allowed = '{1, 1};

    // retransmissions on both dies, so the counter has something to clear
    cut = '1;
    quota = 2;
    limit = 0;
    while ((cnt_retx[0] < 2 || cnt_retx[1] < 2) && limit < 100000) begin
      @(posedge sb_clk[0]);
      limit++;
    end
    cut = '0;
    if (cnt_retx[0] < 2 || cnt_retx[1] < 2) $fatal(1, "no retransmissions with the wire cut");
    wait_traffic(2);
    wait_up();

    for (int die = 0; die < 2; die++) begin
      reset_and_check(die, 1'b0, 1'b1);
      wait_up();
      reset_and_check(die, 1'b1, 1'b0);
      wait_up();
      reset_and_check(die, 1'b1, 1'b1);
      wait_up();
    end
    remote_check(2);
    $display("tb_sideband: PASS, %0d first-cycle checks after resets", reset_checks);
  endtask

  // Link-domain resets of die 0 that abandon a message on its way to die 1. The frame monitor
  // records what each die puts on its wire, before the wire model drops anything.
  // die 0's clock periods
  localparam realtime SB_PERIOD = 7.5;
  localparam realtime LINK_PERIOD = 1.88;

  logic [63:0] wire_frame[2][$];
  realtime wire_end[2][$];
  int wire_cuts[2];

  for (genvar die = 0; die < 2; die++) begin : g_mon
    logic clk_q;
    int bits;
    int quiet;
    logic [63:0] shift;

    initial begin
      clk_q = 1'b0;
      bits = 0;
      quiet = 0;
      shift = '0;
    end

    // a complete frame is logged with the time at which its last rising edge was seen, one
    // sideband clock after it went out
    always @(posedge sb_clk[die]) begin
      clk_q <= tx_clk[die];
      if (tx_clk[die] && !clk_q) begin
        shift[bits] = tx_data[die];
        quiet = 0;
        bits++;
        if (bits == 64) begin
          wire_frame[die].push_back(shift);
          wire_end[die].push_back($realtime);
          bits = 0;
        end
      end else if (bits != 0) begin
        quiet++;
        if (quiet > 8) begin
          wire_cuts[die]++;
          bits = 0;
        end
      end
    end
  end

  // last arrival of a message from die 0's link side in its sideband domain
  realtime lmsg_arrival;

  always @(posedge sb_clk[0]) begin
    if (g_die[0].u_dut.lmsg_valid) lmsg_arrival = $realtime;
  end

  int void_errors;

  function automatic void void_error(input string text);
    void_errors++;
    $error("%s", text);
  endfunction

  task automatic wait_sb(input int die, input int cycles);
    repeat (cycles) @(posedge sb_clk[die]);
  endtask

  // a directed message of a die, offered to its link side, and returned once handed over
  function automatic void offer_directed(input int die, output int number,
                                         output sb_msg_t message);
    number = sent_count[die] + 1;
    message.code = SBM_STEP;
    message.payload = {8'(die), 8'(epoch[die]), 32'(number)};
    send_msg[die] = message;
    send_pending[die] = 1'b1;
  endfunction

  task automatic send_directed(input int die, output int number, output sb_msg_t message);
    int limit;
    offer_directed(die, number, message);
    limit = 0;
    while (sent_count[die] < number && limit < 100000) begin
      @(posedge link_clk[die]);
      limit++;
    end
    if (sent_count[die] < number) $fatal(1, "die %0d: message %0d was not taken", die, number);
  endtask

  function automatic int deliveries(input int die, input int number);
    deliveries = 0;
    for (int index = 0; index < rx_log_number[die].size(); index++) begin
      if (rx_log_number[die][index] == number) deliveries++;
    end
  endfunction

  task automatic wait_delivered(input int die, input int number);
    int limit;
    limit = 0;
    while (deliveries(die, number) == 0 && limit < 100000) begin
      @(posedge sb_clk[0]);
      limit++;
    end
    if (deliveries(die, number) == 0) $fatal(1, "die %0d: message %0d never delivered", die, number);
  endtask

  function automatic int wire_bits(input int die);
    wire_bits = die == 0 ? g_mon[0].bits : g_mon[1].bits;
  endfunction

  task automatic wait_wire(input int die, input int bits);
    int limit;
    limit = 0;
    while (wire_bits(die) < bits && limit < 100000) begin
      @(posedge sb_clk[die]);
      limit++;
    end
    if (wire_bits(die) < bits) $fatal(1, "die %0d: no frame on the wire", die);
  endtask

  realtime reset_edge;
  realtime release_edge;

  // holds die 0's link reset for 20 sideband clocks and releases it at a link clock edge; the
  // first edge at which a message can be handed over is checked against the interface bound
  task automatic void_hold_release(input string what);
    realtime ready_edge;
    int limit;
    repeat (20) @(posedge sb_clk[0]);
    @(posedge link_clk[0]);
    link_rst_n[0] <= 1'b1;
    @(posedge link_clk[0]);
    release_edge = $realtime;
    limit = 0;
    while (!msg_in_ready[0] && limit < 10000) begin
      @(posedge link_clk[0]);
      limit++;
    end
    ready_edge = $realtime;
    if (!(ready_edge - release_edge > 4 * LINK_PERIOD + SB_PERIOD + 0.001
          && ready_edge - release_edge <= 6 * LINK_PERIOD + 3 * SB_PERIOD + 0.001)) begin
      void_error($sformatf(
                 "%s: first handover %0.2f ns after the release, expected over %0.2f and at most %0.2f",
                 what, ready_edge - release_edge, 4 * LINK_PERIOD + SB_PERIOD,
                 6 * LINK_PERIOD + 3 * SB_PERIOD));
    end
  endtask

  task automatic void_reset(input string what);
    @(posedge link_clk[0]);
    link_rst_n[0] <= 1'b0;
    @(posedge link_clk[0]);
    reset_edge = $realtime;
    void_hold_release(what);
  endtask

  // After the reset the abandoned message reaches die 1's link side only from a frame whose last
  // rising edge went out before the sideband domain acted on the void, 4 sideband clocks after the
  // reset at the latest. The next message arrives exactly once, and die 0 sends the given number of
  // voids and retransmissions. Frames that end in those 4 clocks are counted.
  int frames_before;
  logic [31:0] retx_before;
  int complete_after_reset;

  task automatic void_mark();
    frames_before = wire_frame[0].size();
    retx_before   = cnt_retx[0];
  endtask

  task automatic void_check(input string what, input int old_number, input sb_msg_t old_msg,
                            input int next_number, input int voids_expected,
                            input int retx_expected);
    bit old_whole;
    bit old_late;
    bit old_seen;
    logic old_seq;
    int voids;
    old_whole = 1'b0;
    old_late = 1'b0;
    old_seen = 1'b0;
    old_seq  = 1'b0;
    voids    = 0;

    // wait out a retransmission of anything still outstanding
    wait_delivered(1, next_number);
    wait_sb(0, 3 * TIMEOUT);

    for (int index = frames_before; index < wire_frame[0].size(); index++) begin
      logic [63:0] frame;
      frame = wire_frame[0][index];
      if (!frame[0] && frame[7:2] == old_msg.code && frame[55:8] == old_msg.payload) begin
        old_seen = 1'b1;
        old_seq  = frame[1];
        if (wire_end[0][index] - SB_PERIOD > reset_edge + 4 * SB_PERIOD - 0.001) begin
          void_error($sformatf("%s: message %0d sent whole %0.2f ns after the reset", what,
                               old_number, wire_end[0][index] - SB_PERIOD - reset_edge));
        end else begin
          old_whole = 1'b1;
          if (wire_end[0][index] > reset_edge) old_late = 1'b1;
        end
      end
      if (!frame[0] && frame[7:2] == SBM_VOID && wire_end[0][index] > reset_edge) begin
        voids++;
        if (frame[55:8] != '0) void_error($sformatf("%s: void sent with a payload", what));
        if (old_seen && frame[1] != old_seq) begin
          void_error($sformatf("%s: void sent with seq %0b, the message had %0b", what, frame[1],
                               old_seq));
        end
      end
    end
    if (old_late) complete_after_reset++;
    if (voids != voids_expected) begin
      void_error($sformatf("%s: %0d voids sent, expected %0d", what, voids, voids_expected));
    end

    for (int index = 0; index < rx_log_number[1].size(); index++) begin
      if (rx_log_number[1][index] == old_number && rx_log_time[1][index] > reset_edge
          && !old_whole) begin
        void_error($sformatf("%s: message %0d delivered %0.2f ns after the reset", what,
                             old_number, rx_log_time[1][index] - reset_edge));
      end
      if (rx_log_time[1][index] > reset_edge && rx_log_number[1][index] != old_number
          && rx_log_number[1][index] != next_number) begin
        void_error($sformatf("%s: message %0d delivered after the reset", what,
                             rx_log_number[1][index]));
      end
    end
    if (deliveries(1, old_number) > 1) begin
      void_error($sformatf("%s: message %0d delivered %0d times", what, old_number,
                           deliveries(1, old_number)));
    end
    if (deliveries(1, next_number) != 1) begin
      void_error($sformatf("%s: next message %0d delivered %0d times", what, next_number,
                           deliveries(1, next_number)));
    end
    if (cnt_retx[0] - retx_before != 32'(retx_expected)) begin
      void_error($sformatf("%s: %0d retransmissions counted, expected %0d", what,
                           cnt_retx[0] - retx_before, retx_expected));
    end
    if ($test$plusargs("trace")) begin
      $display("%0t %s: voids %0d, old message whole %0b, in the last 4 clocks %0b", $time, what,
               voids, old_whole, old_late);
    end
  endtask

  // seq of the last whole request frame of a message on die 0's wire
  function automatic logic request_seq(input sb_msg_t message);
    request_seq = 1'b0;
    for (int index = 0; index < wire_frame[0].size(); index++) begin
      if (!wire_frame[0][index][0] && wire_frame[0][index][7:2] == message.code
          && wire_frame[0][index][55:8] == message.payload) begin
        request_seq = wire_frame[0][index][1];
      end
    end
  endfunction

  // replies of die 1 with a code and seq after the reset
  function automatic int replies(input logic [SB_CODE_W-1:0] code, input logic seq);
    replies = 0;
    for (int index = 0; index < wire_frame[1].size(); index++) begin
      if (wire_frame[1][index][0] && wire_frame[1][index][7:2] == code
          && wire_frame[1][index][1] == seq && wire_end[1][index] > reset_edge) begin
        replies++;
      end
    end
  endfunction

  // a message held in the sideband: behind a remote access, and taken but not yet on the wire
  task automatic test_void_queued();
    int old_number;
    int next_number;
    int other_number;
    sb_msg_t old_msg;
    sb_msg_t next_msg;
    sb_msg_t other_msg;
    rra_rsp_t rsp;

    void_mark();
    fork
      remote(1'b0, 12'h040, 32'h0, rsp);
      begin
        wait_sb(0, 8);
        send_directed(0, old_number, old_msg);
        wait_sb(0, 20);
        if (!g_die[0].u_dut.lmsg_full) $fatal(1, "queued: the message is not held in the sideband");
        void_reset("queued behind a remote access");
      end
    join
    if (rsp.timeout || rsp.error || rsp.rdata != regs[1][16]) begin
      void_error($sformatf("queued: remote read returned %0h timeout %0b error %0b", rsp.rdata,
                           rsp.timeout, rsp.error));
    end
    send_directed(0, next_number, next_msg);
    void_check("queued behind a remote access", old_number, old_msg, next_number, 0, 0);

    void_mark();
    send_directed(1, other_number, other_msg);
    wait_wire(0, 1);
    send_directed(0, old_number, old_msg);
    wait_sb(0, 20);
    if (!g_die[0].u_dut.u_engine.out_valid_r || g_die[0].u_dut.u_engine.out_sent_r) begin
      $fatal(1, "queued: the message is not waiting for the wire");
    end
    void_reset("waiting for the wire");
    send_directed(0, next_number, next_msg);
    void_check("waiting for the wire", old_number, old_msg, next_number, 0, 0);
    wait_delivered(0, other_number);
  endtask

  // a request whose frame was lost awaits its retransmission, and the void's first copy is lost
  task automatic test_void_lost();
    int old_number;
    int next_number;
    sb_msg_t old_msg;
    sb_msg_t next_msg;

    void_mark();
    cut[0] = 1'b1;
    send_directed(0, old_number, old_msg);
    wait_wire(0, 4);
    cut[0] = 1'b0;
    while (wire_frame[0].size() == frames_before) @(posedge sb_clk[0]);
    wait_sb(0, 300);
    cut[0] = 1'b1;
    fork
      void_reset("lost frame");
      begin
        wait_wire(0, 4);
        cut[0] = 1'b0;
      end
    join
    send_directed(0, next_number, next_msg);
    void_check("lost frame", old_number, old_msg, next_number, 2, 1);
    if (replies(SBM_VOID, request_seq(old_msg)) != 1) begin
      void_error($sformatf("lost frame: %0d void replies, expected 1",
                           replies(SBM_VOID, request_seq(old_msg))));
    end
  endtask

  // A request frame on the wire at the reset, from its first bit to its last. The last rising
  // edge follows the 63rd by 4 sideband clocks, so the later resets come before or after it.
  task automatic test_void_wire();
    int old_number;
    int next_number;
    sb_msg_t old_msg;
    sb_msg_t next_msg;
    int positions[7] = '{1, 24, 48, 63, 63, 63, 63};
    int delays[7] = '{0, 0, 0, 0, 1, 2, 3};
    string what;

    for (int index = 0; index < 7; index++) begin
      what = $sformatf("frame on the wire after %0d bits and %0d clocks", positions[index],
                       delays[index]);
      void_mark();
      send_directed(0, old_number, old_msg);
      wait_wire(0, positions[index]);
      wait_sb(0, delays[index]);
      void_reset(what);
      send_directed(0, next_number, next_msg);
      void_check(what, old_number, old_msg, next_number, 1, 0);
    end
    if (wire_cuts[0] == 0 || complete_after_reset == 0) begin
      void_error($sformatf("%0d frames cut short and %0d finished after the reset, expected both",
                           wire_cuts[0], complete_after_reset));
    end
  endtask

  // the partner took the request and its reply was lost, so it answers the void with that reply
  task automatic test_void_reply_lost();
    int old_number;
    int next_number;
    sb_msg_t old_msg;
    sb_msg_t next_msg;

    void_mark();
    cut[1] = 1'b1;
    send_directed(0, old_number, old_msg);
    wait_wire(1, 4);
    cut[1] = 1'b0;
    wait_delivered(1, old_number);
    wait_sb(0, 300);
    void_reset("reply lost");
    send_directed(0, next_number, next_msg);
    void_check("reply lost", old_number, old_msg, next_number, 1, 0);
    if (replies(old_msg.code, request_seq(old_msg)) != 1
        || replies(SBM_VOID, request_seq(old_msg)) != 0) begin
      void_error($sformatf(
                 "reply lost: the void was answered %0d times with the stored reply and %0d with a void",
                 replies(old_msg.code, request_seq(old_msg)), replies(SBM_VOID, request_seq(old_msg))));
    end
  endtask

  // a message handed over 0 to 3 link clocks before the reset, still crossing to the sideband
  task automatic test_void_crossing();
    int old_number;
    int next_number;
    sb_msg_t old_msg;
    sb_msg_t next_msg;
    int stale;
    int limit;
    stale = 0;

    for (int iteration = 0; iteration < 24; iteration++) begin
      void_mark();
      repeat ($urandom_range(7)) @(posedge link_clk[0]);
      offer_directed(0, old_number, old_msg);
      limit = 0;
      do begin
        @(posedge link_clk[0]);
        limit++;
      end while (!(msg_in_valid[0] && msg_in_ready[0]) && limit < 100000);
      if (limit == 100000) $fatal(1, "crossing: message %0d was not taken", old_number);
      repeat (iteration % 4) @(posedge link_clk[0]);
      link_rst_n[0] <= 1'b0;
      @(posedge link_clk[0]);
      reset_edge = $realtime;
      void_hold_release($sformatf("crossing %0d", iteration));
      if (lmsg_arrival > reset_edge) stale++;
      send_directed(0, next_number, next_msg);
      void_check($sformatf("crossing %0d", iteration), old_number, old_msg, next_number, 0, 0);
    end
    if (stale == 0) $fatal(1, "crossing: no message reached the sideband domain after a reset");
    $display("tb_sideband: %0d of 24 messages reached the sideband domain after the reset", stale);
  endtask

  task automatic test_void();
    loss_allowed = '{1, 1};
    void_errors = 0;
    complete_after_reset = 0;
    if ($test$plusargs("test=void_queued")) test_void_queued();
    else if ($test$plusargs("test=void_lost")) test_void_lost();
    else if ($test$plusargs("test=void_wire")) test_void_wire();
    else if ($test$plusargs("test=void_reply_lost")) test_void_reply_lost();
    else if ($test$plusargs("test=void_crossing")) test_void_crossing();
    else $fatal(1, "unknown void test");
    remote_check(2);
    $display(
        "tb_sideband: %s, %0d void check errors, %0d frames cut short, %0d finished after the reset, %0d retransmissions",
        void_errors == 0 ? "PASS" : "FAIL", void_errors, wire_cuts[0], complete_after_reset,
        cnt_retx[0]);
  endtask

  // watchdog
  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

  initial begin
    rra_rsp_t rsp;
    int limit;
    reset_checks = 0;

    for (int die = 0; die < 2; die++) begin
      sent_count[die] = 0;
      last_rx[die] = 0;
      rx_count[die] = 0;
      gaps[die] = 0;
      loss_allowed[die] = 0;
      partner_new_count[die] = 0;
      send_pending[die] = 1'b0;
      wire_cuts[die] = 0;
      epoch[die] = 0;
      last_epoch[die] = 0;
      for (int index = 0; index < 1024; index++) regs[die][index] = $urandom;
    end
    remote_ok = 0;
    lmsg_arrival = 0;
    quota = 0;
    drop_pct = 0;
    flip_pct = 0;
    cut = '0;
    rra_valid = '0;
    rra_req = '0;
    sb_rst_n = '0;
    link_rst_n = '0;
    repeat (10) @(posedge sb_clk[0]);
    sb_rst_n   = 2'b11;
    link_rst_n = 2'b11;

    // clean start, then lossy traffic
    wait_up();
    remote_check(2);
    if ($test$plusargs("test=reset_reads")) begin
      test_reset_reads();
      $finish;
    end
    if ($test$plusargs("test=void")) begin
      test_void();
      $finish;
    end
    drop_pct = 5;
    flip_pct = 5;
    quota = MSGS / 3;
    wait_traffic(MSGS / 3);
    remote_check(4);

    // sideband-only reset of die 0 under traffic, remote access right after it
    loss_allowed = '{1, 1};
    @(posedge sb_clk[0]);
    sb_rst_n[0] = 1'b0;
    repeat (5) @(posedge sb_clk[0]);
    sb_rst_n[0] = 1'b1;
    remote(1'b0, 12'h010, 32'h0, rsp);
    if (!rsp.timeout && !rsp.error && rsp.rdata != regs[1][4]) begin
      $error("remote read after reset returned %0h, expected %0h", rsp.rdata, regs[1][4]);
    end
    wait_up();
    remote_check(2);
    loss_allowed = '{0, 0};
    quota = 2 * MSGS / 3;
    wait_traffic(2 * MSGS / 3);

    // full reset of die 1 under traffic
    loss_allowed = '{1, 1};
    @(posedge sb_clk[1]);
    sb_rst_n[1]   = 1'b0;
    link_rst_n[1] = 1'b0;
    repeat (5) @(posedge sb_clk[1]);
    sent_count[1] = 0;
    epoch[1]++;
    sb_rst_n[1]   = 1'b1;
    link_rst_n[1] = 1'b1;
    wait_up();
    remote_check(2);
    quota = MSGS;
    wait_traffic(MSGS / 3);
    loss_allowed = '{0, 0};
    wait_traffic(MSGS);

    // remote access times out while the wire is cut
    cut = '1;
    remote(1'b0, 12'h020, 32'h0, rsp);
    if (!rsp.timeout) $error("remote read with the wire cut did not time out");
    cut   = '0;
    limit = 0;
    while (!sb_up[0] && limit < 100000) begin
      @(posedge sb_clk[0]);
      limit++;
    end
    remote_check(2);

    if (partner_new_count[1] < 2 || partner_new_count[0] < 2) begin
      $error("partner_new seen %0d and %0d times, expected at least 2 each", partner_new_count[0],
             partner_new_count[1]);
    end

    // every training code of the build under test reached both dies
    if (check_codes) begin
      for (int die = 0; die < 2; die++) begin
        for (int index = 0; index <= int'(code_span); index++) begin
          if (code_count[die][index] == 0) begin
            $error("die %0d: no message with code %02h delivered", die, SBM_CAPS + index);
          end
        end
      end
      $display("tb_sideband: codes 10 to %0h delivered %p", SBM_CAPS + code_span, code_count);
    end

    $display(
        "tb_sideband: PASS messages %0d/%0d received, %0d remote checks, retransmissions %0d/%0d, drops %0d/%0d, flips %0d/%0d, gaps after resets %0d/%0d",
        rx_count[0], rx_count[1], remote_ok, cnt_retx[0], cnt_retx[1], g_die[0].u_wire.drops,
        g_die[1].u_wire.drops, g_die[0].u_wire.flips, g_die[1].u_wire.flips, gaps[0], gaps[1]);
    $finish;
  end

endmodule
