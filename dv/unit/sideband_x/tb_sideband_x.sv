`timescale 1ns / 1ps

module tb_sideband_x;
  import rd2d_pkg::*;

  localparam int DIES = 2;
  localparam int MEM_WORDS = 16;
  localparam longint WATCHDOG_NS = 64'd60_000_000;

  // clocks and resets
  logic            sb_clk         [DIES];
  logic            link_clk       [DIES];
  logic            sb_rst_n       [DIES];
  logic            link_rst_n     [DIES];
  real             sb_half        [DIES];
  real             link_half      [DIES];

  // dut ports
  logic            tx_clk         [DIES];
  logic            tx_data        [DIES];
  logic            rx_clk         [DIES];
  logic            rx_data        [DIES];
  logic     [15:0] timeout;
  logic            sb_up          [DIES];
  logic     [31:0] cnt_retx       [DIES];
  logic            rra_valid      [DIES];
  rra_req_t        rra_req        [DIES];
  logic            rra_ready      [DIES];
  logic            rra_rsp_valid  [DIES];
  rra_rsp_t        rra_rsp        [DIES];
  logic            rri_valid      [DIES];
  rra_req_t        rri_req        [DIES];
  logic            rri_rsp_valid  [DIES];
  logic     [31:0] rri_rdata      [DIES];
  logic            msg_valid      [DIES];
  sb_msg_t         msg            [DIES];
  logic            msg_ready      [DIES];
  logic            dmsg_valid     [DIES];
  sb_msg_t         dmsg           [DIES];
  logic            dmsg_ready     [DIES];
  logic            link_up        [DIES];
  logic            partner_new    [DIES];

  // testbench state
  int              epoch;
  int              errors;
  int              drop_pct;
  int              flip_pct;
  bit              traffic_on;
  bit              rra_on;
  int              sent_serial    [DIES];
  int              sent_epoch     [DIES];
  int              send_ep        [DIES] [int];
  bit              received       [DIES] [int];
  int              got_serial     [DIES];
  int              got_epoch      [DIES];
  int              delivered      [DIES];
  int              pn_count       [DIES];
  int              retx_model     [DIES];
  int              frames_sent    [DIES];
  int              frames_dropped;
  int              frames_flipped;
  int              rra_ok         [DIES];
  int              rra_err        [DIES];
  int              rra_timeout    [DIES];
  int              rra_first_err;
  bit              rra_hold       [DIES];
  logic     [31:0] mem            [DIES] [MEM_WORDS];
  bit              wdata_seen     [DIES] [bit         [31:0]];

  // +codes=bond adds the bonded build's map codes, and each message's code is then checked
  int unsigned     code_span;
  bit              check_codes;
  logic [SB_CODE_W-1:0] sent_code [DIES] [int];
  int              delivered_code [DIES] [8];
  int              acked_code     [DIES] [8];

  for (genvar d = 0; d < DIES; d++) begin : g_clk
    initial begin
      sb_clk[d] = 1'b0;
      forever #(sb_half[d]) sb_clk[d] = !sb_clk[d];
    end
    initial begin
      link_clk[d] = 1'b0;
      forever #(link_half[d]) link_clk[d] = !link_clk[d];
    end
  end

  for (genvar d = 0; d < DIES; d++) begin : g_die
    rd2d_sideband u_dut (
        .i_sb_clk       (sb_clk[d]),
        .i_sb_rst_n     (sb_rst_n[d]),
        .i_link_clk     (link_clk[d]),
        .i_link_rst_n   (link_rst_n[d]),
        .o_sb_tx_clk    (tx_clk[d]),
        .o_sb_tx_data   (tx_data[d]),
        .i_sb_rx_clk    (rx_clk[d]),
        .i_sb_rx_data   (rx_data[d]),
        .i_timeout      (timeout),
        .o_sb_up        (sb_up[d]),
        .o_cnt_retx     (cnt_retx[d]),
        .i_rra_valid    (rra_valid[d]),
        .i_rra_req      (rra_req[d]),
        .o_rra_ready    (rra_ready[d]),
        .o_rra_rsp_valid(rra_rsp_valid[d]),
        .o_rra_rsp      (rra_rsp[d]),
        .o_rri_valid    (rri_valid[d]),
        .o_rri_req      (rri_req[d]),
        .i_rri_rsp_valid(rri_rsp_valid[d]),
        .i_rri_rdata    (rri_rdata[d]),
        .i_msg_valid    (msg_valid[d]),
        .i_msg          (msg[d]),
        .o_msg_ready    (msg_ready[d]),
        .o_msg_valid    (dmsg_valid[d]),
        .o_msg          (dmsg[d]),
        .i_msg_ready    (dmsg_ready[d]),
        .o_link_up      (link_up[d]),
        .o_partner_new  (partner_new[d])
    );
  end

  function automatic logic [7:0] crc8(logic [55:0] body);
    logic [7:0] crc = '0;
    for (int i = 0; i < 56; i++) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ body[i]) ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // lossy channel, die d transmits to die 1-d
  for (genvar d = 0; d < DIES; d++) begin : g_chan
    logic          tx_clk_q;
    int            falls;
    int            idle;
    bit            drop;
    int            flip_at;
    logic   [63:0] shift;
    int            bits;
    logic   [63:0] last_req;
    bit            have_req;
    longint        cycle;
    longint        frame_start;
    longint        req_end;

    assign rx_clk[1-d]  = tx_clk[d] && !drop;
    assign rx_data[1-d] = tx_data[d] ^ (falls == flip_at);

    task automatic choose();
      drop    = $urandom_range(99) < drop_pct;
      flip_at = $urandom_range(99) < flip_pct ? $urandom_range(63) : -1;
      if (drop) frames_dropped++;
      if (flip_at >= 0 && !drop) frames_flipped++;
    endtask

    initial begin
      falls = 0;
      idle = 0;
      drop = 1'b0;
      flip_at = -1;
      tx_clk_q = 1'b0;
      cycle = 0;
      have_req = 1'b0;
      shift = '0;
      last_req = '0;
    end

    // count falling edges, which start each new bit
    always @(posedge sb_clk[d]) begin
      tx_clk_q <= tx_clk[d];
      if (sb_rst_n[d] && !tx_clk_q && tx_clk[d] && falls == 0 && idle < 32) begin
        $error("die %0d started a frame %0d clocks after the last one", d, idle);
        errors++;
      end
      if (tx_clk_q && !tx_clk[d]) begin
        idle <= 0;
        if (falls == 63) begin
          falls <= 0;
          choose();
        end else begin
          falls <= falls + 1;
        end
      end else if (!tx_clk[d]) begin
        idle <= idle + 1;
        if (idle == 20 && falls != 0) begin
          falls <= 0;
          choose();
        end
      end
    end

    // decode what die d sends, to count its retransmissions
    always @(posedge sb_clk[d]) begin
      cycle++;
      if (!sb_rst_n[d]) begin
        have_req = 1'b0;
        retx_model[d] = 0;
      end else if (!tx_clk_q && tx_clk[d]) begin
        shift[falls] = tx_data[d];
        if (falls == 0) frame_start = cycle;
      end else if (tx_clk_q && !tx_clk[d] && falls == 63) begin
        logic [63:0] key;
        frames_sent[d]++;
        if (shift[63:56] != crc8(shift[55:0])) begin
          $error("die %0d sent a frame with a bad crc", d);
          errors++;
        end
        if (!shift[0] && shift[7:2] == SBM_REG_READ && shift[55:20] != '0) begin
          $error("die %0d sent a register read with payload bits above the address set", d);
          errors++;
        end
        if (!shift[0] && shift[7:2] == SBM_REG_WRITE && shift[55:52] != '0) begin
          $error("die %0d sent a register write with payload bits above the data set", d);
          errors++;
        end
        if (shift[0] && shift[7:2] == SBM_REG_WACK && shift[55:8] != '0) begin
          $error("die %0d sent a write answer with a payload", d);
          errors++;
        end
        if (shift[0] && shift[7:2] == SBM_REG_RDATA && shift[55:40] != '0) begin
          $error("die %0d sent read data with payload bits above 31 set", d);
          errors++;
        end
        if (shift[0] && shift[7:2] >= SBM_CAPS && shift[7:2] <= SBM_MAP1_ECHO) begin
          if (shift[55:8] != '0) begin
            $error("die %0d acknowledged training code %02h with a payload", d, shift[7:2]);
            errors++;
          end
          acked_code[d][shift[7:2]-SBM_CAPS]++;
        end
        key = shift;
        // a hello may change its need bit between copies, and its crc with it
        if (shift[7:2] == SBM_HELLO) begin
          key[16] = 1'b0;
          key[63:56] = '0;
        end
        if (!shift[0]) begin
          if (have_req && key == last_req) begin
            retx_model[d]++;
            if (frame_start - req_end < longint'(timeout)) begin
              $error("die %0d retransmitted %0d clocks after the last copy", d,
                     frame_start - req_end);
              errors++;
            end
          end
          last_req = key;
          req_end  = cycle;
          have_req = 1'b1;
        end
      end
    end
  end

  // sequencer side: sends numbered messages and checks what arrives
  for (genvar d = 0; d < DIES; d++) begin : g_seq
    logic link_rst_q;
    logic first_cycle;

    // a message is offered in the first cycle after each link reset
    always @(posedge link_clk[d]) link_rst_q <= link_rst_n[d];
    assign first_cycle = link_rst_n[d] && !link_rst_q;

    always @(posedge link_clk[d]) begin
      if (!link_rst_n[d]) begin
        msg_valid[d]  <= 1'b0;
        dmsg_ready[d] <= 1'b0;
      end else begin
        dmsg_ready[d] <= $urandom_range(3) != 0;
        if (msg_valid[d] && msg_ready[d]) begin
          msg_valid[d] <= 1'b0;
        end
        if ((!msg_valid[d] || msg_ready[d]) && (traffic_on && link_up[d] && $urandom_range(
                7
            ) == 0 || first_cycle)) begin
          sent_serial[d]++;
          sent_epoch[d]              = epoch;
          // a message sent while the session is down may be dropped
          send_ep[d][sent_serial[d]] = sb_up[d] && link_up[d] ? epoch : -1;
          sent_code[d][sent_serial[d]] = SB_CODE_W'(SBM_CAPS + $urandom_range(code_span));
          msg_valid[d]   <= 1'b1;
          msg[d].code    <= sent_code[d][sent_serial[d]];
          msg[d].payload <= {8'(d), 8'h00, 32'(sent_serial[d])};
        end
        if (dmsg_valid[d] && dmsg_ready[d]) begin
          int serial;
          serial = int'(dmsg[d].payload[31:0]);
          if (dmsg[d].payload[47:40] != 8'(1 - d)) begin
            $error("die %0d got a message that is not from its partner", d);
            errors++;
          end
          if (serial <= got_serial[d]) begin
            $error("die %0d got message %0d after %0d (duplicate or reordered)", d, serial,
                   got_serial[d]);
            errors++;
          end else begin
            // a message may be lost only if a reset came after it was sent
            for (int k = got_serial[d] + 1; k < serial; k++) begin
              if (send_ep[1-d][k] == epoch) begin
                $error("die %0d lost message %0d within one session", d, k);
                errors++;
              end
            end
          end
          if (check_codes) begin
            if (dmsg[d].code != sent_code[1-d][serial]) begin
              $error("die %0d got message %0d with code %02h, sent with %02h", d, serial,
                     dmsg[d].code, sent_code[1-d][serial]);
              errors++;
            end else begin
              delivered_code[d][dmsg[d].code-SBM_CAPS]++;
            end
          end
          got_serial[d] = serial;
          received[d][serial] = 1'b1;
          got_epoch[d] = epoch;
          delivered[d]++;
        end
        if (partner_new[d]) begin
          pn_count[d]++;
          epoch++;
          if (dmsg_valid[d]) begin
            $error("die %0d shows a message with o_partner_new", d);
            errors++;
          end
        end
      end
    end
  end

  // a session change on either die
  for (genvar d = 0; d < DIES; d++) begin : g_epoch
    logic sb_up_q;
    always @(posedge sb_clk[d]) begin
      sb_up_q <= sb_up[d];
      if (sb_up_q && !sb_up[d]) epoch++;
    end
  end

  // register file model answering the partner
  for (genvar d = 0; d < DIES; d++) begin : g_regs
    initial begin
      rri_rsp_valid[d] = 1'b0;
      rri_rdata[d] = '0;
      for (int i = 0; i < MEM_WORDS; i++) mem[d][i] = 32'(i);
      forever begin
        @(posedge sb_clk[d]);
        if (sb_rst_n[d] && rri_valid[d]) begin
          rra_req_t req;
          int index;
          req   = rri_req[d];
          index = int'(req.addr[5:2]);
          repeat ($urandom_range(1, 4)) @(posedge sb_clk[d]);
          if (req.write) begin
            if (wdata_seen[d].exists(req.wdata)) begin
              $error("die %0d performed write %08x twice", d, req.wdata);
              errors++;
            end
            wdata_seen[d][req.wdata] = 1'b1;
            mem[d][index] = req.wdata;
          end
          rri_rdata[d] <= req.write ? '0 : mem[d][index];
          rri_rsp_valid[d] <= 1'b1;
          @(posedge sb_clk[d]);
          rri_rsp_valid[d] <= 1'b0;
        end
      end
    end
  end

  // one remote access, held like the register file holds it
  task automatic remote_access(int d, bit first);
    rra_req_t req;
    bit up_throughout;
    int start_epoch;
    int waited;
    int partner;
    partner = 1 - d;
    req.write = 1'($urandom_range(1));
    req.addr = 12'({$urandom_range(MEM_WORDS - 1), 2'b00});
    req.wdata = {8'(d), 24'($urandom)};
    up_throughout = sb_up[d];
    start_epoch = epoch;
    rra_valid[d] <= 1'b1;
    rra_req[d]   <= req;
    waited = 0;
    forever begin
      @(posedge sb_clk[d]);
      if (!sb_rst_n[d]) begin
        rra_valid[d] <= 1'b0;
        return;
      end
      if (!sb_up[d]) up_throughout = 1'b0;
      if (rra_ready[d] && rra_valid[d]) rra_valid[d] <= 1'b0;
      if (rra_rsp_valid[d]) begin
        rra_valid[d] <= 1'b0;
        break;
      end
      waited++;
      if (waited > 200000) begin
        $error("die %0d remote access never ended", d);
        errors++;
        return;
      end
    end
    // a lossy channel may hold the answer past the timeout, a clean one never
    if (rra_rsp[d].timeout) begin
      if (waited < 16 * int'(timeout)) begin
        $error("die %0d remote access timed out after %0d clocks, before 16 x %0d", d, waited,
               timeout);
        errors++;
      end else if (drop_pct == 0 && flip_pct == 0) begin
        $error("die %0d remote access timed out on a clean channel", d);
        errors++;
      end
      rra_timeout[d]++;
    end
    if (first && !rra_rsp[d].error) begin
      $error("die %0d access in the first cycle after reset did not end with error", d);
      errors++;
    end
    if (first && rra_rsp[d].error) rra_first_err++;
    if (rra_rsp[d].timeout) begin
      // already reported, and a timed-out access carries no read data
    end else if (rra_rsp[d].error) begin
      rra_err[d]++;
      if (up_throughout && start_epoch == epoch) begin
        $error("die %0d remote access failed while the session was up", d);
        errors++;
      end
    end else begin
      rra_ok[d]++;
      if (!req.write && rra_rsp[d].rdata != mem[partner][req.addr[5:2]]) begin
        $error("die %0d remote read of %03x returned %08x, expected %08x", d, req.addr,
               rra_rsp[d].rdata, mem[partner][req.addr[5:2]]);
        errors++;
      end
      if (req.write && mem[partner][req.addr[5:2]] != req.wdata) begin
        $error("die %0d remote write of %03x not performed", d, req.addr);
        errors++;
      end
    end
  endtask

  for (genvar d = 0; d < DIES; d++) begin : g_rra
    initial begin
      rra_valid[d] = 1'b0;
      rra_req[d]   = '0;
      rra_hold[d]  = 1'b0;
      forever begin
        @(posedge sb_clk[d]);
        if (sb_rst_n[d] && rra_on && !rra_hold[d] && $urandom_range(15) == 0) begin
          remote_access(d, 1'b0);
        end
      end
    end
  end

  // resets
  task automatic sb_reset(int d, int cycles);
    epoch++;
    @(posedge sb_clk[d]);
    sb_rst_n[d] <= 1'b0;
    repeat (cycles) @(posedge sb_clk[d]);
    sb_rst_n[d] <= 1'b1;
  endtask

  task automatic link_reset(int d, int cycles);
    epoch++;
    @(posedge link_clk[d]);
    link_rst_n[d] <= 1'b0;
    repeat (cycles) @(posedge link_clk[d]);
    link_rst_n[d] <= 1'b1;
  endtask

  // an access presented in the first cycle after the sideband reset
  task automatic reset_with_access(int d, int cycles);
    rra_hold[d] = 1'b1;
    wait (rra_valid[d] == 1'b0);
    sb_reset(d, cycles);
    remote_access(d, 1'b1);
    rra_hold[d] = 1'b0;
  endtask

  task automatic wait_up(string what);
    int waited;
    waited = 0;
    while (!(sb_up[0] && sb_up[1] && link_up[0] && link_up[1])) begin
      @(posedge sb_clk[0]);
      waited++;
      if (waited > 100000) begin
        $fatal(1, "sideband not up after %s", what);
      end
    end
  endtask

  task automatic run_traffic(int messages);
    int start  [DIES];
    int waited;
    for (int d = 0; d < DIES; d++) start[d] = delivered[d];
    waited = 0;
    while (delivered[0] - start[0] < messages || delivered[1] - start[1] < messages) begin
      @(posedge sb_clk[0]);
      waited++;
      if (waited > 400000) begin
        $fatal(1, "traffic stalled: sent %0d/%0d delivered %0d/%0d up %b%b link %b%b",
               sent_serial[0], sent_serial[1], delivered[0], delivered[1], sb_up[0], sb_up[1],
               link_up[0], link_up[1]);
      end
    end
  endtask

  task automatic expect_partner_new(int prior[DIES], string what);
    int waited;
    waited = 0;
    while (pn_count[0] == prior[0] || pn_count[1] == prior[1]) begin
      @(posedge sb_clk[0]);
      waited++;
      if (waited > 100000) $fatal(1, "no o_partner_new on both dies after %s", what);
    end
  endtask

  initial begin
    int seed;
    int pn_before[DIES];
    int first_serial;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    epoch = 0;
    errors = 0;
    drop_pct = 0;
    flip_pct = 0;
    traffic_on = 1'b0;
    rra_on = 1'b0;
    for (int d = 0; d < DIES; d++) begin
      sent_serial[d] = 0;
      got_serial[d] = 0;
      got_epoch[d] = -1;
      delivered[d] = 0;
      pn_count[d] = 0;
      retx_model[d] = 0;
      frames_sent[d] = 0;
      rra_ok[d] = 0;
      rra_err[d] = 0;
      rra_timeout[d] = 0;
      sb_half[d] = 3.75 + 0.013 * $urandom_range(10) * (d == 0 ? 1 : -1);
      link_half[d] = 0.9375 + 0.3 * $urandom_range(4);
      sb_rst_n[d] = 1'b0;
      link_rst_n[d] = 1'b0;
    end
    frames_dropped = 0;
    frames_flipped = 0;
    rra_first_err  = 0;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 16'(700 + $urandom_range(400));
    check_codes = $test$plusargs("codes=bond");
    code_span   = check_codes ? SBM_MAP1_ECHO - SBM_CAPS : SBM_FAIL - SBM_CAPS;

    // start, with an access and a message in the first cycle
    fork
      sb_reset(0, 20);
      sb_reset(1, 24);
      link_reset(0, 30);
      link_reset(1, 40);
    join
    fork
      remote_access(0, 1'b1);
      remote_access(1, 1'b1);
    join
    wait_up("start");
    $display("sideband up at %0t", $time);

    // lossy traffic
    drop_pct = 8;
    flip_pct = 8;
    traffic_on = 1'b1;
    rra_on = 1'b1;
    run_traffic(30);
    $display("traffic done, retx %0d %0d", cnt_retx[0], cnt_retx[1]);

    // sideband-only reset of die 0
    for (int d = 0; d < DIES; d++) pn_before[d] = pn_count[d];
    reset_with_access(0, 16 + $urandom_range(20));
    wait_up("sideband reset");
    expect_partner_new(pn_before, "sideband reset");
    run_traffic(15);
    $display("sideband reset recovered at %0t", $time);

    // full reset of die 1
    for (int d = 0; d < DIES; d++) pn_before[d] = pn_count[d];
    fork
      link_reset(1, 16 + $urandom_range(60));
      reset_with_access(1, 16 + $urandom_range(20));
    join
    wait_up("full reset");
    expect_partner_new(pn_before, "full reset");
    run_traffic(15);
    $display("full reset recovered at %0t", $time);

    // link-only reset of die 0 keeps the session
    link_reset(0, 16 + $urandom_range(60));
    repeat (2) @(posedge link_clk[0]);
    first_serial = sent_serial[0];
    wait_up("link reset");
    run_traffic(15);
    $display("link reset recovered at %0t", $time);

    // drain on a clean channel
    rra_on = 1'b0;
    traffic_on = 1'b0;
    drop_pct = 0;
    flip_pct = 0;
    repeat (40 * int'(timeout)) @(posedge sb_clk[0]);
    for (int d = 0; d < DIES; d++) begin
      if (sent_epoch[1-d] == epoch && got_serial[d] != sent_serial[1-d]) begin
        $error("die %0d received up to %0d of %0d messages", d, got_serial[d], sent_serial[1-d]);
        errors++;
      end
      if (cnt_retx[d] != 32'(retx_model[d])) begin
        $error("die %0d counted %0d retransmissions, %0d seen on the wire", d, cnt_retx[d],
               retx_model[d]);
        errors++;
      end
      if (cnt_retx[d] == 0) begin
        $error("die %0d never retransmitted", d);
        errors++;
      end
      if (rra_ok[d] == 0) begin
        $error("die %0d completed no remote access", d);
        errors++;
      end
    end
    if (!received[1].exists(first_serial)) begin
      $error("message %0d from the first cycle after the link reset was not delivered",
             first_serial);
      errors++;
    end
    if (check_codes) begin
      for (int d = 0; d < DIES; d++) begin
        for (int index = 0; index <= int'(code_span); index++) begin
          if (delivered_code[d][index] == 0 || acked_code[d][index] == 0) begin
            $error("die %0d: code %02h delivered %0d times and acknowledged %0d times", d,
                   SBM_CAPS + index, delivered_code[d][index], acked_code[d][index]);
            errors++;
          end
        end
      end
      $display("codes 10 to 17 delivered %p, acknowledged %p", delivered_code, acked_code);
    end
    if (rra_first_err != 4) begin
      $error("only %0d of 4 first-cycle accesses ended with error", rra_first_err);
      errors++;
    end
    $display(
        "tb_sideband_x %s: messages %0d/%0d, retx %0d/%0d, frames %0d/%0d dropped %0d flipped %0d, remote ok %0d/%0d error %0d/%0d timeout %0d/%0d, partner_new %0d/%0d, errors %0d",
        errors == 0 ? "PASS" : "FAIL", delivered[0], delivered[1], cnt_retx[0], cnt_retx[1],
        frames_sent[0], frames_sent[1], frames_dropped, frames_flipped, rra_ok[0], rra_ok[1],
        rra_err[0], rra_err[1], rra_timeout[0], rra_timeout[1], pn_count[0], pn_count[1],
        errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS * 1ns);
    $fatal(1, "watchdog");
  end

endmodule
