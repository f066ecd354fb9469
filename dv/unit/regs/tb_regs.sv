`timescale 1ns / 1ps

// the bonded build's list sets this to 2
`ifndef TB_REGS_MODULES
`define TB_REGS_MODULES 1
`endif

// and the crypto build's lists this to 1
`ifndef TB_REGS_CRYPTO
`define TB_REGS_CRYPTO 0
`endif

module tb_regs;
  import rd2d_pkg::*;

  localparam int unsigned MODULES = `TB_REGS_MODULES;
  localparam bit BONDED = MODULES > 1;
  localparam int unsigned CRYPTO = `TB_REGS_CRYPTO;
  localparam bit CRYPT = CRYPTO != 0;

  typedef rd2d_crypt_pkg::key_t key_t;
  typedef rd2d_crypt_pkg::fixed_t fixed_t;
  typedef rd2d_crypt_pkg::stream_t stream_t;

  import "DPI-C" function int tb_regs_count(input int modules);
  import "DPI-C" function void tb_regs_entry(
    input int index,
    output int unsigned addr,
    output int unsigned reset_value,
    output int unsigned mask,
    output int kind
  );
  import "DPI-C" function int unsigned tb_regs_field_addr(input int field);
  import "DPI-C" function int unsigned tb_regs_field(
    input int field,
    input int unsigned value
  );
  import "DPI-C" function int unsigned tb_regs_status(
    input int unsigned state,
    input int unsigned active,
    input int unsigned failed,
    input int unsigned rate,
    input int unsigned offset_small,
    input int unsigned sb_up,
    input int unsigned rx_width,
    input int unsigned tx_width
  );
  import "DPI-C" function int unsigned tb_regs_lane(
    input int unsigned code,
    input int unsigned window,
    input int unsigned fail_sweep,
    input int unsigned fail_corr
  );
  import "DPI-C" function int unsigned tb_regs_bond_status(
    input int unsigned rx_place,
    input int unsigned tx_place,
    input int unsigned m1_rx_width,
    input int unsigned m1_tx_width
  );
  import "DPI-C" function int unsigned tb_regs_rmt_status(
    input int unsigned busy,
    input int unsigned done,
    input int unsigned timeout,
    input int unsigned error
  );
  import "DPI-C" function int unsigned tb_regs_const(input int which);
  import "DPI-C" function int tb_regs_crypt_count();
  import "DPI-C" function void tb_regs_crypt_entry(
    input int index,
    output int unsigned addr,
    output int unsigned reset_value,
    output int unsigned mask,
    output int kind
  );
  import "DPI-C" function int unsigned tb_regs_key_addr(
    input int side,
    input int stream,
    input int set,
    input int word
  );
  import "DPI-C" function int unsigned tb_regs_crypt_status(
    input int unsigned secure,
    input int unsigned bypass,
    input int unsigned set_held,
    input int unsigned tx_set,
    input int unsigned rx_set,
    input int unsigned switch_pending,
    input int unsigned ctr_max,
    input int unsigned integrity
  );
  import "DPI-C" function int unsigned tb_regs_keyvalid(
    input int side,
    input int stream,
    input int unsigned sets
  );
  import "DPI-C" function int unsigned tb_regs_crypt_field(
    input int field,
    input int unsigned value
  );

  // register kinds of the header table
  localparam int KIND_RO = 0;
  localparam int KIND_RW = 1;
  localparam int KIND_WO = 2;
  localparam int KIND_W1C = 3;
  localparam int KIND_RMT_CTRL = 4;
  localparam int KIND_MIRROR = 5;
  localparam int KIND_SB = 6;
  localparam int KIND_SWITCH = 7;
  localparam int KIND_KEY = 8;

  // configuration fields of the header table
  localparam int F_RATE = 0;
  localparam int F_FORCE_X32 = 1;
  localparam int F_LAT_DET = 2;
  localparam int F_OFFSET = 3;
  localparam int F_WEIGHT_AXI = 4;
  localparam int F_WEIGHT_STREAM = 5;
  localparam int F_DWELL = 6;
  localparam int F_SETTLE = 7;
  localparam int F_MIN_EYE = 8;
  localparam int F_HYST = 9;
  localparam int F_REPLAY_TIMER = 10;
  localparam int F_TIMER_RETRAIN = 11;
  localparam int F_STEP_TIMEOUT = 12;
  localparam int F_ATTEMPTS = 13;
  localparam int F_B_AGE = 14;

  // event counters of the model: stack 0 and the retrain count, then stack 1
  localparam int C_CRC = 0;
  localparam int C_REPLAY = 1;
  localparam int C_TIMER = 2;
  localparam int C_LATE = 3;
  localparam int C_RETRAIN = 4;
  localparam int C_S1_CRC = 5;
  localparam int C_S1_REPLAY = 6;
  localparam int C_S1_TIMER = 7;
  localparam int C_S1_LATE = 8;
  localparam int C_HELD = 9;
  localparam int C_S1_HELD = 10;
  localparam int C_INTEGRITY = 11;
  localparam int C_EPOCH = 12;
  localparam int COUNTERS = 13;

  localparam int unsigned MIRROR_SB_CLOCKS = 16;
  localparam int unsigned MIRROR_LINK_CLOCKS = 16;
  localparam int unsigned RESET_CLOCKS = 20;
  localparam int unsigned RANDOM_OPS = 400;
  localparam int unsigned REMOTE_OPS = 60;

  // clocks and resets
  logic sb_clk = 1'b0;
  logic link_clk = 1'b0;
  logic sb_rst_n = 1'b0;
  logic link_rst_n = 1'b0;
  realtime link_period;

  always #3.75ns sb_clk = ~sb_clk;

  // +link_ps=N picks the link clock period, otherwise the seed picks one of the four rates
  initial begin
    int unsigned period_ps;
    if ($value$plusargs("link_ps=%d", period_ps)) begin
      link_period = period_ps * 1ps;
    end else begin
      case ($urandom_range(
          3, 0
      ))
        0: link_period = 7.5ns;
        1: link_period = 3.75ns;
        2: link_period = 2.5ns;
        default: link_period = 1.876ns;
      endcase
    end
    forever #(link_period / 2) link_clk = ~link_clk;
  end

  // dut
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [15:0] sb_timeout;
  logic sb_up = 1'b0;
  logic [31:0] cnt_sb_retx = '0;
  logic rra_valid;
  rra_req_t rra_req;
  logic rra_ready = 1'b0;
  logic rra_rsp_valid = 1'b0;
  rra_rsp_t rra_rsp = '0;
  logic rri_valid = 1'b0;
  rra_req_t rri_req = '0;
  logic rri_rsp_valid;
  logic [31:0] rri_rdata;
  link_cfg_t cfg_pending;
  logic sw_retrain;
  train_state_e state = TS_RESET;
  logic active = 1'b0;
  logic failed = 1'b0;
  rate_e rate = RATE_4G27;
  lane_map_t tx_map = '0;
  lane_map_t rx_map = '0;
  logic [MF_W-1:0] latency = '0;
  logic offset_small = 1'b0;
  lane_stat_t [LANES-1:0] lane_stat = '0;
  logic ev_crc = 1'b0;
  logic ev_replay = 1'b0;
  logic ev_timer = 1'b0;
  logic ev_late = 1'b0;
  logic ev_retrain = 1'b0;
  logic [31:0] linkup_cycles = '0;
  logic [31:0] cnt_stream_drop = '0;

  // crypto build
  crypt_cfg_t crypt_cfg;
  crypt_match_t crypt_match;
  stream_mask_t switch_req;
  crypt_status_t crypt_status = '0;
  crypt_event_t crypt_event = '0;
  logic key_wr_valid;
  logic key_wr_ready = 1'b1;
  logic key_wr_side;
  stream_t key_wr_stream;
  logic key_wr_set;
  key_t key_wr_key;
  fixed_t key_wr_fixed;

  // module 1 and stack 1, driven in the bonded build only
  lane_map_t m1_tx_map = '0;
  lane_map_t m1_rx_map = '0;
  lane_stat_t [LANES-1:0] m1_lane_stat = '0;
  place_e tx_place = PLACE_SPLIT;
  place_e rx_place = PLACE_SPLIT;
  logic s1_ev_crc = 1'b0;
  logic s1_ev_replay = 1'b0;
  logic s1_ev_timer = 1'b0;
  logic s1_ev_late = 1'b0;
  logic [1:0][HELD_W-1:0] ev_held = '0;

  lane_map_t [MODULES-1:0] dut_tx_map;
  lane_map_t [MODULES-1:0] dut_rx_map;
  lane_stat_t [MODULES-1:0][LANES-1:0] dut_lane_stat;
  logic [MODULES-1:0] dut_ev_crc;
  logic [MODULES-1:0] dut_ev_replay;
  logic [MODULES-1:0] dut_ev_timer;
  logic [MODULES-1:0] dut_ev_late;
  logic [MODULES-1:0][HELD_W-1:0] dut_ev_held;

  if (BONDED) begin : g_bonded
    assign dut_tx_map    = {m1_tx_map, tx_map};
    assign dut_rx_map    = {m1_rx_map, rx_map};
    assign dut_lane_stat = {m1_lane_stat, lane_stat};
    assign dut_ev_crc    = {s1_ev_crc, ev_crc};
    assign dut_ev_replay = {s1_ev_replay, ev_replay};
    assign dut_ev_timer  = {s1_ev_timer, ev_timer};
    assign dut_ev_late   = {s1_ev_late, ev_late};
    assign dut_ev_held   = ev_held;
  end else begin : g_single
    assign dut_tx_map    = tx_map;
    assign dut_rx_map    = rx_map;
    assign dut_lane_stat = lane_stat;
    assign dut_ev_crc    = ev_crc;
    assign dut_ev_replay = ev_replay;
    assign dut_ev_timer  = ev_timer;
    assign dut_ev_late   = ev_late;
    assign dut_ev_held   = ev_held[0];
  end

  rd2d_regs #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_dut (
      .i_sb_clk         (sb_clk),
      .i_sb_rst_n       (sb_rst_n),
      .i_link_clk       (link_clk),
      .i_link_rst_n     (link_rst_n),
      .i_apb_psel       (psel),
      .i_apb_penable    (penable),
      .i_apb_pwrite     (pwrite),
      .i_apb_paddr      (paddr),
      .i_apb_pwdata     (pwdata),
      .i_apb_pstrb      (pstrb),
      .i_apb_pprot      (pprot),
      .o_apb_prdata     (prdata),
      .o_apb_pready     (pready),
      .o_apb_pslverr    (pslverr),
      .o_irq            (irq),
      .o_sb_timeout     (sb_timeout),
      .i_sb_up          (sb_up),
      .i_cnt_sb_retx    (cnt_sb_retx),
      .o_rra_valid      (rra_valid),
      .o_rra_req        (rra_req),
      .i_rra_ready      (rra_ready),
      .i_rra_rsp_valid  (rra_rsp_valid),
      .i_rra_rsp        (rra_rsp),
      .i_rri_valid      (rri_valid),
      .i_rri_req        (rri_req),
      .o_rri_rsp_valid  (rri_rsp_valid),
      .o_rri_rdata      (rri_rdata),
      .o_cfg_pending    (cfg_pending),
      .o_sw_retrain     (sw_retrain),
      .i_state          (state),
      .i_active         (active),
      .i_failed         (failed),
      .i_rate           (rate),
      .i_tx_map         (dut_tx_map),
      .i_rx_map         (dut_rx_map),
      .i_tx_place       (tx_place),
      .i_rx_place       (rx_place),
      .i_latency        (latency),
      .i_offset_small   (offset_small),
      .i_lane_stat      (dut_lane_stat),
      .i_ev_crc         (dut_ev_crc),
      .i_ev_replay      (dut_ev_replay),
      .i_ev_timer       (dut_ev_timer),
      .i_ev_late        (dut_ev_late),
      .i_ev_held        (dut_ev_held),
      .i_ev_retrain     (ev_retrain),
      .i_linkup_cycles  (linkup_cycles),
      .i_cnt_stream_drop(cnt_stream_drop),
      .o_crypt_cfg(crypt_cfg),
      .o_crypt_match(crypt_match),
      .o_crypt_switch_req(switch_req),
      .i_crypt_status(crypt_status),
      .i_crypt_event(crypt_event),
      .o_key_wr_valid(key_wr_valid),
      .i_key_wr_ready(key_wr_ready),
      .o_key_wr_side(key_wr_side),
      .o_key_wr_stream(key_wr_stream),
      .o_key_wr_set(key_wr_set),
      .o_key_wr_key(key_wr_key),
      .o_key_wr_fixed(key_wr_fixed)
  );

  // reference model of the register file
  int unsigned reg_addr[$];
  int unsigned reg_reset[$];
  int unsigned reg_mask[$];
  int reg_kind[$];
  int reg_index[int unsigned];
  int unsigned model_value[int unsigned];
  logic [IRQ_CRYPT_W-1:0] model_irq;
  bit irq_known;
  int unsigned model_rmt_status;
  int unsigned model_rmt_rdata;
  longint unsigned model_count[COUNTERS];

  // placement and module 1 widths as last taken while the link was active
  logic [7:0] bond_held;

  int unsigned errors;
  int unsigned checks;

  function automatic void check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("tb_regs: %s", message);
    end
  endfunction

  function automatic void load_table();
    int unsigned addr;
    int unsigned reset_value;
    int unsigned mask;
    int kind;
    for (int index = 0; index < tb_regs_count(MODULES); index++) begin
      tb_regs_entry(index, addr, reset_value, mask, kind);
      reg_addr.push_back(addr);
      reg_reset.push_back(reset_value);
      reg_mask.push_back(mask);
      reg_kind.push_back(kind);
      reg_index[addr] = index;
    end
    if (CRYPT) begin
      for (int index = 0; index < tb_regs_crypt_count(); index++) begin
        tb_regs_crypt_entry(index, addr, reset_value, mask, kind);
        reg_addr.push_back(addr);
        reg_reset.push_back(reset_value);
        reg_mask.push_back(mask);
        reg_kind.push_back(kind);
        reg_index[addr] = reg_addr.size() - 1;
      end
      reg_mask[reg_index[REG_IRQ_STATUS]] |= tb_regs_const(13);
      reg_mask[reg_index[REG_IRQ_ENABLE]] |= tb_regs_const(13);
    end
  endfunction

  function automatic void model_reset_sb();
    foreach (reg_addr[index]) begin
      if (reg_kind[index] == KIND_RW || reg_kind[index] == KIND_RMT_CTRL) begin
        model_value[reg_addr[index]] = reg_reset[index];
      end
    end
    model_irq = '0;
    irq_known = 1'b1;
    model_rmt_status = 0;
    model_rmt_rdata = 0;
    key_model_reset();
  endfunction

  function automatic bit is_window(input int unsigned addr);
    return addr >= REG_RMT_ADDR && addr <= REG_RMT_RDATA;
  endfunction

  function automatic bit is_mapped(input int unsigned addr);
    return reg_index.exists(addr);
  endfunction

  function automatic bit is_writable(input int unsigned addr);
    int kind;
    if (!is_mapped(addr)) return 1'b0;
    kind = reg_kind[reg_index[addr]];
    return kind == KIND_RW || kind == KIND_WO || kind == KIND_W1C || kind == KIND_RMT_CTRL
        || kind == KIND_SWITCH || kind == KIND_KEY;
  endfunction

  function automatic int unsigned field(input int which);
    return tb_regs_field(which, model_value[tb_regs_field_addr(which)]);
  endfunction

  function automatic link_cfg_t expected_cfg();
    link_cfg_t cfg;
    cfg.rate          = rate_e'(field(F_RATE));
    cfg.force_x32     = field(F_FORCE_X32) != 0;
    cfg.lat_det       = field(F_LAT_DET) != 0;
    cfg.offset        = OFFSET_W'(field(F_OFFSET));
    cfg.weight_axi    = 8'(field(F_WEIGHT_AXI));
    cfg.weight_stream = 8'(field(F_WEIGHT_STREAM));
    cfg.dwell         = 16'(field(F_DWELL));
    cfg.settle        = 8'(field(F_SETTLE));
    cfg.min_eye       = EYE_W'(field(F_MIN_EYE));
    cfg.hyst          = 8'(field(F_HYST));
    cfg.replay_timer  = 16'(field(F_REPLAY_TIMER));
    cfg.timer_retrain = 4'(field(F_TIMER_RETRAIN));
    cfg.step_timeout  = 16'(field(F_STEP_TIMEOUT));
    cfg.attempts      = 4'(field(F_ATTEMPTS));
    cfg.b_age         = 8'(field(F_B_AGE));
    return cfg;
  endfunction

  function automatic int unsigned lane_value(input lane_stat_t stat);
    return tb_regs_lane(stat.code, stat.window, stat.fail_sweep, stat.fail_corr);
  endfunction

  function automatic logic [7:0] bond_live();
    return {m1_tx_map.width, m1_rx_map.width, tx_place, rx_place};
  endfunction

  // value of a mirrored register from the inputs the testbench drives
  function automatic int unsigned mirror_value(input int unsigned addr);
    int unsigned lane;
    logic [7:0] bond;
    case (addr)
      REG_STATUS:
      return tb_regs_status(
          state, active, failed, rate, offset_small, sb_up, rx_map.width, tx_map.width
      );
      REG_LATENCY: return latency;
      REG_RX_FAIL0: return rx_map.failed[31:0];
      REG_RX_FAIL1: return rx_map.failed[63:32];
      REG_RX_FAIL2: return 32'(rx_map.failed[LANES-1:64]);
      REG_TX_FAIL0: return tx_map.failed[31:0];
      REG_TX_FAIL1: return tx_map.failed[63:32];
      REG_TX_FAIL2: return 32'(tx_map.failed[LANES-1:64]);
      REG_CNT_CRC: return 32'(model_count[0]);
      REG_CNT_REPLAY: return 32'(model_count[1]);
      REG_CNT_TIMER: return 32'(model_count[2]);
      REG_CNT_LATE: return 32'(model_count[3]);
      REG_CNT_RETRAIN: return 32'(model_count[4]);
      REG_CNT_DROP: return cnt_stream_drop;
      REG_LINKUP_CYCLES: return linkup_cycles;
      REG_BOND_STATUS: begin
        bond = active ? bond_live() : bond_held;
        return tb_regs_bond_status(bond[1:0], bond[3:2], bond[5:4], bond[7:6]);
      end
      REG_M1_RX_FAIL0: return m1_rx_map.failed[31:0];
      REG_M1_RX_FAIL1: return m1_rx_map.failed[63:32];
      REG_M1_RX_FAIL2: return 32'(m1_rx_map.failed[LANES-1:64]);
      REG_M1_TX_FAIL0: return m1_tx_map.failed[31:0];
      REG_M1_TX_FAIL1: return m1_tx_map.failed[63:32];
      REG_M1_TX_FAIL2: return 32'(m1_tx_map.failed[LANES-1:64]);
      REG_S1_CNT_CRC: return 32'(model_count[C_S1_CRC]);
      REG_S1_CNT_REPLAY: return 32'(model_count[C_S1_REPLAY]);
      REG_S1_CNT_TIMER: return 32'(model_count[C_S1_TIMER]);
      REG_S1_CNT_LATE: return 32'(model_count[C_S1_LATE]);
      REG_CNT_HELD: return 32'(model_count[C_HELD]);
      REG_S1_CNT_HELD: return 32'(model_count[C_S1_HELD]);
      REG_CRYPT_STATUS: return crypt_status_value();
      REG_CRYPT_KEYVALID: return keyvalid_value();
      REG_CNT_INTEGRITY: return 32'(model_count[C_INTEGRITY]);
      REG_CNT_EPOCH: return 32'(model_count[C_EPOCH]);
      default: begin
        if (addr >= REG_M1_LANE_BASE) begin
          lane = (addr - REG_M1_LANE_BASE) / 4;
          return lane_value(m1_lane_stat[lane]);
        end
        lane = (addr - REG_LANE_BASE) / 4;
        return tb_regs_lane(
            lane_stat[lane].code,
            lane_stat[lane].window,
            lane_stat[lane].fail_sweep,
            lane_stat[lane].fail_corr
        );
      end
    endcase
  endfunction

  // the bonded build's addresses, in both builds
  int unsigned bond_addr[$];

  function automatic void load_bond_addr();
    for (int unsigned addr = REG_BOND_STATUS; addr <= REG_S1_CNT_HELD; addr += 4) begin
      bond_addr.push_back(addr);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      bond_addr.push_back(REG_M1_LANE_BASE + 4 * lane);
    end
  endfunction

  // expected read data, and whether the model knows it
  function automatic bit expected_read(input int unsigned addr, input bit remote,
                                       output int unsigned value);
    int kind;
    value = 0;
    if (!is_mapped(addr) || (remote && is_window(addr))) return 1'b1;
    kind = reg_kind[reg_index[addr]];
    case (kind)
      KIND_RO: begin
        if (addr == REG_RMT_STATUS) value = model_rmt_status;
        else if (addr == REG_RMT_RDATA) value = model_rmt_rdata;
        else value = reg_reset[reg_index[addr]];
      end
      KIND_RW, KIND_RMT_CTRL: value = model_value[addr];
      KIND_W1C: begin
        value = model_irq;
        return irq_known;
      end
      KIND_SB: value = cnt_sb_retx;
      KIND_MIRROR: value = mirror_value(addr);
      default: value = 0;
    endcase
    return 1'b1;
  endfunction

  function automatic int unsigned merge_bytes(
      input int unsigned old_value, input int unsigned new_value, input logic [3:0] strobe);
    int unsigned result;
    result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) result[8*b+:8] = new_value[8*b+:8];
    end
    return result;
  endfunction

  // returns 1 when the write requests a retrain
  function automatic bit model_write(input int unsigned addr, input int unsigned data,
                                     input logic [3:0] strobe, input bit remote);
    int index;
    if (!is_writable(addr) || (remote && is_window(addr))) return 1'b0;
    if (remote && is_key(addr)) return 1'b0;
    index = reg_index[addr];
    case (reg_kind[index])
      KIND_RW, KIND_RMT_CTRL: begin
        model_value[addr] = merge_bytes(model_value[addr], data, strobe) & reg_mask[index];
      end
      KIND_W1C: begin
        if (strobe[0]) model_irq[IRQ_W-1:0] &= ~data[IRQ_W-1:0];
        if (CRYPT && strobe[2]) begin
          model_irq[IRQ_CRYPT_W-1:IRQ_INTEGRITY] &= ~data[IRQ_CRYPT_W-1:IRQ_INTEGRITY];
        end
      end
      KIND_KEY: key_model_write(addr, data, strobe);
      KIND_WO: begin
        if (strobe[0] && (data & tb_regs_const(1)) != 0) begin
          foreach (model_count[k]) model_count[k] = 0;
        end
        return strobe[0] && (data & tb_regs_const(0)) != 0;
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // crypto build: staged key words per set, and the commits they make in written order
  typedef struct {
    int unsigned set_index;
    key_t key;
    fixed_t fixed;
  } commit_t;

  localparam int unsigned KEY_SETS = 16;
  localparam int unsigned KEY_SET_WORDS = 9;
  localparam int unsigned FIXED_WORD = 8;

  logic [31:0] key_stage[KEY_SETS][KEY_SET_WORDS];
  commit_t key_expected[$];

  function automatic bit is_key(input int unsigned addr);
    return is_mapped(addr) && reg_kind[reg_index[addr]] == KIND_KEY;
  endfunction

  function automatic void key_model_reset();
    foreach (key_stage[set, word]) key_stage[set][word] = '0;
  endfunction

  // set index side * 8 + stream * 2 + set, as the window lays them out
  function automatic void key_model_write(input int unsigned addr, input int unsigned data,
                                          input logic [3:0] strobe);
    int unsigned set_index;
    int unsigned word;
    commit_t commit;
    set_index = (addr - REG_CRYPT_KEY_BASE) / 64;
    word = ((addr - REG_CRYPT_KEY_BASE) % 64) / 4;
    key_stage[set_index][word] = merge_bytes(key_stage[set_index][word], data, strobe);
    if (word == FIXED_WORD) begin
      commit.set_index = set_index;
      for (int w = 0; w < FIXED_WORD; w++) commit.key[32*w+:32] = key_stage[set_index][w];
      commit.fixed = fixed_t'(key_stage[set_index][FIXED_WORD]);
      key_expected.push_back(commit);
      for (int w = 0; w < KEY_SET_WORDS; w++) key_stage[set_index][w] = '0;
    end
  endfunction

  function automatic crypt_cfg_t expected_crypt_cfg();
    crypt_cfg_t cfg;
    cfg.secure = stream_mask_t'(tb_regs_crypt_field(0, model_value[REG_CRYPT_CFG]));
    cfg.epoch  = EPOCH_LEN_W'(tb_regs_crypt_field(1, model_value[REG_CRYPT_CFG]));
    return cfg;
  endfunction

  function automatic crypt_match_t expected_crypt_match();
    crypt_match_t match;
    match.value2 = TDEST_W'(tb_regs_crypt_field(2, model_value[REG_CRYPT_MATCH]));
    match.mask2  = TDEST_W'(tb_regs_crypt_field(3, model_value[REG_CRYPT_MATCH]));
    match.value3 = TDEST_W'(tb_regs_crypt_field(4, model_value[REG_CRYPT_MATCH]));
    match.mask3  = TDEST_W'(tb_regs_crypt_field(5, model_value[REG_CRYPT_MATCH]));
    return match;
  endfunction

  function automatic int unsigned crypt_status_value();
    int unsigned value;
    value = tb_regs_crypt_status(
        crypt_status.secure,
        crypt_status.bypass,
        crypt_status.set_held,
        crypt_status.tx_set,
        crypt_status.rx_set,
        crypt_status.switch_pending,
        crypt_status.ctr_max,
        crypt_status.integrity
    );
    return value;
  endfunction

  function automatic int unsigned keyvalid_value();
    int unsigned value;
    value = 0;
    for (int side = 0; side < 2; side++) begin
      for (int stream = 0; stream < CRYPT_STREAMS; stream++) begin
        value |= tb_regs_keyvalid(side, stream, crypt_status.key_valid[side][stream]);
      end
    end
    return value;
  endfunction

  function automatic int unsigned irq_all();
    return CRYPT ? 32'h3F | tb_regs_const(13) : 32'h3F;
  endfunction

  // apb bus functional model; phases start at the falling edge, so a setup phase may
  // follow an access phase at once without two drives meeting in one time step
  task automatic apb_setup(input bit write, input int unsigned addr, input int unsigned wdata,
                           input logic [3:0] strobe);
    @(negedge sb_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
  endtask

  task automatic apb_enable();
    @(negedge sb_clk);
    penable = 1'b1;
  endtask

  task automatic apb_finish(output int unsigned rdata, output bit error);
    @(posedge sb_clk);
    check(pready === 1'b1, $sformatf("pready low in the access phase at 0x%03h", paddr));
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     input logic [3:0] strobe, output int unsigned rdata, output bit error);
    apb_setup(write, addr, wdata, strobe);
    apb_enable();
    apb_finish(rdata, error);
  endtask

  task automatic apb_idle(input int unsigned cycles);
    repeat (cycles) @(posedge sb_clk);
  endtask

  // one access, checked against the model
  task automatic access_checked(input bit write, input int unsigned addr, input int unsigned wdata,
                                input logic [3:0] strobe);
    int unsigned rdata;
    int unsigned expected;
    bit error;
    bit known;
    known = expected_read(addr, 1'b0, expected);
    apb(write, addr, wdata, strobe, rdata, error);
    if (write) begin
      check(error == !is_writable(addr), $sformatf(
            "write 0x%03h: pslverr %0d, expected %0d", addr, error, !is_writable(addr)));
      void'(model_write(addr, wdata, strobe, 1'b0));
    end else begin
      check(error == !is_mapped(addr), $sformatf(
            "read 0x%03h: pslverr %0d, expected %0d", addr, error, !is_mapped(addr)));
      if (known) begin
        check(rdata == expected, $sformatf(
              "read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, expected));
      end
    end
  endtask

  task automatic write_checked(input int unsigned addr, input int unsigned wdata);
    access_checked(1'b1, addr, wdata, 4'hF);
  endtask

  task automatic read_expect(input int unsigned addr, input int unsigned expected,
                             input string what);
    int unsigned rdata;
    bit error;
    apb(1'b0, addr, 0, 4'h0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s: read 0x%03h = 0x%08h err %0d, expected 0x%08h", what, addr, rdata, error, expected));
  endtask

  task automatic wait_mirror();
    repeat (MIRROR_SB_CLOCKS) @(posedge sb_clk);
    repeat (MIRROR_LINK_CLOCKS) @(posedge link_clk);
    @(posedge sb_clk);
  endtask

  function automatic int unsigned random_unmapped();
    int unsigned addr;
    do begin
      case ($urandom_range(
          4, 0
      ))
        0: addr = $urandom_range(12'hFFF, 12'h210);
        4: addr = $urandom_range(12'h8F, 12'h88);
        1: addr = $urandom_range(12'hFF, 12'hA4);
        2: addr = $urandom_range(12'h3F, 12'h2C);
        default: addr = reg_addr[$urandom_range(reg_addr.size()-1, 0)] + $urandom_range(3, 1);
      endcase
    end while (is_mapped(
        addr
    ));
    return addr;
  endfunction

  // link-domain monitor
  int unsigned retrain_pulses;
  link_cfg_t cfg_at_pulse;
  crypt_cfg_t crypt_cfg_at_pulse;
  crypt_match_t crypt_match_at_pulse;
  logic sw_retrain_q;

  always @(posedge link_clk) begin
    if (link_rst_n) begin
      if (sw_retrain) begin
        retrain_pulses++;
        cfg_at_pulse = cfg_pending;
        crypt_cfg_at_pulse = crypt_cfg;
        crypt_match_at_pulse = crypt_match;
      end
      check(!$isunknown(sw_retrain) && !$isunknown(cfg_pending), "unknown link-domain output");
      check(!$isunknown({crypt_cfg, crypt_match, switch_req, key_wr_valid}),
            "unknown crypto output in the link domain");
      check(!(sw_retrain && sw_retrain_q), "o_sw_retrain longer than one cycle");
    end
    sw_retrain_q <= sw_retrain;
  end

  always @(posedge sb_clk) begin
    if (sb_rst_n) begin
      check(!$isunknown({irq, rra_valid, rri_rsp_valid, pready}), "unknown sideband output");
    end
  end

  // switch requests and key commits as the key engine sees them
  stream_mask_t switch_seen;
  int unsigned switch_pulses;
  int unsigned commits_taken;
  commit_t commit_offered;
  bit commit_waiting;
  int unsigned ready_gap_max = 0;
  bit ready_hold = 1'b0;
  int unsigned ready_gap;

  always @(posedge link_clk) begin
    if (link_rst_n && switch_req != '0) begin
      switch_seen |= switch_req;
      switch_pulses++;
    end
  end

  always @(posedge link_clk) begin
    commit_t taken;
    if (!link_rst_n) begin
      commit_waiting = 1'b0;
    end else begin
      if (commit_waiting) begin
        check(key_wr_valid, "key commit withdrawn before it was taken");
        check({key_wr_side, key_wr_stream, key_wr_set} == commit_offered.set_index
              && key_wr_key == commit_offered.key && key_wr_fixed == commit_offered.fixed,
              "key commit changed before it was taken");
      end
      if (key_wr_valid && key_wr_ready) begin
        commits_taken++;
        taken.set_index = {key_wr_side, key_wr_stream, key_wr_set};
        taken.key = key_wr_key;
        taken.fixed = key_wr_fixed;
        if (key_expected.size() == 0) begin
          check(1'b0, $sformatf("unexpected key commit of set %0d", taken.set_index));
        end else begin
          check(taken.set_index == key_expected[0].set_index
                && taken.key == key_expected[0].key && taken.fixed == key_expected[0].fixed,
                $sformatf(
                "key commit of set %0d fixed 0x%08h, expected set %0d fixed 0x%08h%s",
                taken.set_index, taken.fixed, key_expected[0].set_index, key_expected[0].fixed,
                taken.key == key_expected[0].key ? "" : " and another key"));
          void'(key_expected.pop_front());
        end
      end
      commit_waiting = key_wr_valid && !key_wr_ready;
      commit_offered.set_index = {key_wr_side, key_wr_stream, key_wr_set};
      commit_offered.key = key_wr_key;
      commit_offered.fixed = key_wr_fixed;
    end
  end

  // The key engine takes a commit, then holds ready low for up to ready_gap_max clocks as an
  // expansion would. ready_hold keeps it low for a directed test.
  always @(posedge link_clk) begin
    if (!link_rst_n) begin
      key_wr_ready <= !ready_hold;
      ready_gap = 0;
    end else if (ready_hold) begin
      key_wr_ready <= 1'b0;
    end else if (key_wr_valid && key_wr_ready && ready_gap_max > 0) begin
      ready_gap = $urandom_range(ready_gap_max, 1);
      key_wr_ready <= 1'b0;
    end else if (ready_gap > 0) begin
      ready_gap--;
      key_wr_ready <= ready_gap == 0;
    end else begin
      key_wr_ready <= 1'b1;
    end
  end

  // event generator in the link domain
  bit events_on;
  int unsigned event_percent = 20;

  // the generator lets go of the event inputs one cycle after it stops, for directed pulses
  bit events_on_q;

  // stack 1's events draw their own numbers after stack 0's, so the x64 build's stimulus stays
  always @(posedge link_clk) begin
    logic [C_HELD-1:0] pulse;
    pulse = '0;
    for (int k = 0; k < 5; k++) begin
      pulse[k] = events_on && ($urandom_range(99, 0) < event_percent);
    end
    if (BONDED) begin
      for (int k = C_S1_CRC; k <= C_S1_LATE; k++) begin
        pulse[k] = events_on && ($urandom_range(99, 0) < event_percent);
      end
    end
    if (events_on || events_on_q) begin
      ev_crc     <= pulse[0];
      ev_replay  <= pulse[1];
      ev_timer   <= pulse[2];
      ev_late    <= pulse[3];
      ev_retrain <= pulse[4];
      if (BONDED) begin
        s1_ev_crc    <= pulse[5];
        s1_ev_replay <= pulse[6];
        s1_ev_timer  <= pulse[7];
        s1_ev_late   <= pulse[8];
      end
    end
    // entries held by the merge, several in one clock, in the bonded build
    if (BONDED && (events_on || events_on_q)) begin
      for (int s = 0; s < 2; s++) begin
        ev_held[s] <= events_on && ($urandom_range(99, 0) < event_percent) ?
            HELD_W'($urandom_range(9, 1)) : '0;
      end
    end
    if (CRYPT && (events_on || events_on_q)) begin
      crypt_event <= '{
          key_refused: events_on && ($urandom_range(99, 0) < event_percent),
          ctr_max: events_on && ($urandom_range(99, 0) < event_percent),
          set_held: events_on && ($urandom_range(99, 0) < event_percent),
          integrity: events_on && ($urandom_range(99, 0) < event_percent),
          epoch_checked: events_on && ($urandom_range(99, 0) < event_percent)
      };
    end
    events_on_q <= events_on;
  end

  // the model counts what the dut samples, one cycle after the drive
  always @(posedge link_clk) begin
    if (link_rst_n) begin
      logic [C_HELD-1:0] seen;
      seen = {
        s1_ev_late, s1_ev_timer, s1_ev_replay, s1_ev_crc, ev_retrain, ev_late, ev_timer, ev_replay,
        ev_crc
      };
      for (int k = 0; k < C_HELD; k++) begin
        if (seen[k] && model_count[k] != 64'hFFFF_FFFF) model_count[k]++;
      end
      if (BONDED) begin
        for (int s = 0; s < 2; s++) begin
          model_count[C_HELD+s] += longint'(ev_held[s]);
          if (model_count[C_HELD+s] > 64'hFFFF_FFFF) model_count[C_HELD+s] = 64'hFFFF_FFFF;
        end
      end
      if (ev_crc || s1_ev_crc) model_irq[IRQ_CRC_ERR] = 1'b1;
      if (CRYPT) begin
        if (crypt_event.integrity && model_count[C_INTEGRITY] != 64'hFFFF_FFFF) begin
          model_count[C_INTEGRITY]++;
        end
        if (crypt_event.epoch_checked && model_count[C_EPOCH] != 64'hFFFF_FFFF) begin
          model_count[C_EPOCH]++;
        end
        if (crypt_event.integrity) model_irq[IRQ_INTEGRITY] = 1'b1;
        if (crypt_event.set_held) model_irq[IRQ_SET_HELD] = 1'b1;
        if (crypt_event.ctr_max) model_irq[IRQ_CTR_MAX] = 1'b1;
        if (crypt_event.key_refused) model_irq[IRQ_KEY_REFUSED] = 1'b1;
      end
    end
  end

  // placement and widths held by the dut while the link is not active
  always @(posedge link_clk) begin
    if (!link_rst_n) bond_held = '0;
    else if (active) bond_held = bond_live();
  end

  // Every mirror launched while the link is active carries the placement in use. Reads alone
  // cannot see the first active cycle, so the mirror's source word is watched.
  if (BONDED) begin : g_bond_watch
    always @(posedge link_clk) begin
      if (link_rst_n && active) begin
        check({u_dut.link_bond.tx_width, u_dut.link_bond.rx_width, u_dut.link_bond.tx_place,
               u_dut.link_bond.rx_place} == bond_live(),
              "mirror launched while active without the placement in use");
      end
    end
  end

  task automatic pulse_event(input int which);
    @(posedge link_clk);
    case (which)
      C_CRC: ev_crc <= 1'b1;
      C_REPLAY: ev_replay <= 1'b1;
      C_TIMER: ev_timer <= 1'b1;
      C_LATE: ev_late <= 1'b1;
      C_S1_CRC: s1_ev_crc <= 1'b1;
      C_S1_REPLAY: s1_ev_replay <= 1'b1;
      C_S1_TIMER: s1_ev_timer <= 1'b1;
      C_S1_LATE: s1_ev_late <= 1'b1;
      default: ev_replay <= 1'b1;
    endcase
    @(posedge link_clk);
    ev_crc       <= 1'b0;
    ev_replay    <= 1'b0;
    ev_timer     <= 1'b0;
    ev_late      <= 1'b0;
    s1_ev_crc    <= 1'b0;
    s1_ev_replay <= 1'b0;
    s1_ev_timer  <= 1'b0;
    s1_ev_late   <= 1'b0;
  endtask

  // resets
  task automatic sb_reset_first_access(input bit write, input int unsigned addr,
                                       input int unsigned wdata);
    int unsigned rdata;
    bit error;
    int unsigned expected;
    @(negedge sb_clk);
    sb_rst_n = 1'b0;
    psel     = 1'b0;
    penable  = 1'b0;
    repeat (RESET_CLOCKS - 1) @(negedge sb_clk);
    model_reset_sb();

    // setup phase in the last reset cycle, access phase in the first cycle after it
    apb_setup(write, addr, wdata, 4'hF);
    @(negedge sb_clk);
    sb_rst_n = 1'b1;
    penable  = 1'b1;
    apb_finish(rdata, error);
    if (write) begin
      check(!error, "first write after sideband reset failed");
      void'(model_write(addr, wdata, 4'hF, 1'b0));
    end else begin
      void'(expected_read(addr, 1'b0, expected));
      check(
          !error && rdata == expected, $sformatf(
          "first read after sideband reset 0x%03h = 0x%08h, expected 0x%08h", addr, rdata, expected
          ));
    end
  endtask

  task automatic link_reset(input bit event_first_cycle);
    @(posedge link_clk);
    link_rst_n <= 1'b0;
    repeat (RESET_CLOCKS * 4) @(posedge link_clk);
    foreach (model_count[k]) model_count[k] = 0;
    link_rst_n <= 1'b1;
    if (event_first_cycle) ev_crc <= 1'b1;
    @(posedge link_clk);
    ev_crc <= 1'b0;
  endtask

  // tests
  task automatic test_reset_values();
    foreach (reg_addr[index]) begin
      access_checked(1'b0, reg_addr[index], 0, 4'h0);
    end
    check(cfg_pending == LINK_CFG_DEFAULT, "o_cfg_pending is not the default after reset");
    check(sb_timeout == 16'(model_value[REG_CFG_SB]), "o_sb_timeout reset value");
    check(!irq && !rra_valid, "irq or remote request after reset");
  endtask

  task automatic test_read_only_and_unmapped();
    foreach (reg_addr[index]) begin
      if (!is_writable(reg_addr[index])) begin
        access_checked(1'b1, reg_addr[index], $urandom, 4'hF);
        access_checked(1'b0, reg_addr[index], 0, 4'h0);
      end
    end
    repeat (40) begin
      int unsigned addr;
      addr = random_unmapped();
      access_checked($urandom_range(1, 0), addr, $urandom, 4'($urandom));
    end
  endtask

  task automatic test_random_access();
    repeat (RANDOM_OPS) begin
      int unsigned addr;
      int unsigned data;
      bit write;
      if ($urandom_range(9, 0) == 0) addr = random_unmapped();
      else addr = reg_addr[$urandom_range(reg_addr.size()-1, 0)];
      write = $urandom_range(1, 0);
      data  = $urandom;

      // retrain, remote start, key switches and key commits have directed tests of their own
      if (addr == REG_CTRL) data &= ~tb_regs_const(0);
      if (addr == REG_RMT_CTRL) data &= ~tb_regs_const(2);
      if (CRYPT && (addr == REG_CRYPT_CTRL || is_key(addr))) write = 1'b0;
      access_checked(write, addr, data, 4'($urandom));
      apb_idle($urandom_range(2, 0));
    end
    check(sb_timeout == 16'(model_value[REG_CFG_SB]), "o_sb_timeout follows REG_CFG_SB");
  endtask

  task automatic test_cfg_mirror();
    int unsigned fields_addr[$] = '{
        REG_CFG_LINK,
        REG_CFG_OFFSET,
        REG_CFG_WEIGHT,
        REG_CFG_DWELL,
        REG_CFG_EYE,
        REG_CFG_REPLAY,
        REG_CFG_TRAIN,
        REG_CFG_B_AGE
    };
    int unsigned pulses;
    wait_mirror();
    check(cfg_pending == expected_cfg(), "o_cfg_pending differs from the registers");
    repeat (8) begin
      write_checked(fields_addr[$urandom_range(fields_addr.size()-1, 0)], $urandom);
      wait_mirror();
      check(cfg_pending == expected_cfg(), "o_cfg_pending not updated within the mirror bound");
    end

    // a retrain follows the settings written before it
    repeat (6) begin
      link_cfg_t expected;
      repeat ($urandom_range(
          3, 1
      )) begin
        write_checked(fields_addr[$urandom_range(fields_addr.size()-1, 0)], $urandom);
      end
      expected = expected_cfg();
      pulses   = retrain_pulses;
      write_checked(REG_CTRL, tb_regs_const(0));
      wait_mirror();
      check(retrain_pulses == pulses + 1, $sformatf(
            "retrain gave %0d pulses, expected 1", retrain_pulses - pulses));
      check(cfg_at_pulse == expected, "settings at the retrain pulse are not those written before");
      wait_mirror();
      check(retrain_pulses == pulses + 1, "spurious retrain pulse");
    end

    // requests faster than the mirror merge, never cancel
    pulses = retrain_pulses;
    repeat (4) write_checked(REG_CTRL, tb_regs_const(0));
    wait_mirror();
    wait_mirror();
    check(retrain_pulses > pulses && retrain_pulses <= pulses + 4, $sformatf(
          "four quick retrain requests gave %0d pulses", retrain_pulses - pulses));

    // no request without strobe on byte 0 or without the bit
    pulses = retrain_pulses;
    access_checked(1'b1, REG_CTRL, tb_regs_const(0), 4'hE);
    write_checked(REG_CTRL, 32'hFFFF_FFFC);
    wait_mirror();
    check(retrain_pulses == pulses, "retrain without the request bit");
  endtask

  task automatic read_counters();
    for (int unsigned addr = REG_CNT_CRC; addr <= REG_CNT_RETRAIN; addr += 4) begin
      access_checked(1'b0, addr, 0, 4'h0);
    end
    if (BONDED) begin
      for (int unsigned addr = REG_S1_CNT_CRC; addr <= REG_S1_CNT_LATE; addr += 4) begin
        access_checked(1'b0, addr, 0, 4'h0);
      end
    end
    if (CRYPT) begin
      access_checked(1'b0, REG_CNT_INTEGRITY, 0, 4'h0);
      access_checked(1'b0, REG_CNT_EPOCH, 0, 4'h0);
    end
  endtask

  task automatic test_counters();
    events_on = 1'b1;
    repeat (400) @(posedge link_clk);
    events_on = 1'b0;
    wait_mirror();
    read_counters();

    // clear, then count again
    write_checked(REG_CTRL, tb_regs_const(1));
    wait_mirror();
    read_counters();
    events_on = 1'b1;
    repeat (100) @(posedge link_clk);
    events_on = 1'b0;
    wait_mirror();
    read_counters();

    // saturation
    @(negedge link_clk);
    force u_dut.u_link.cnt_crc_r = {MODULES{32'hFFFF_FFFD}};
    @(negedge link_clk);
    release u_dut.u_link.cnt_crc_r;
    model_count[0] = 32'hFFFF_FFFD;
    if (BONDED) model_count[C_S1_CRC] = 32'hFFFF_FFFD;
    repeat (5) pulse_event(0);
    wait_mirror();
    read_expect(REG_CNT_CRC, 32'hFFFF_FFFF, "saturated counter");
    check(model_count[0] == 64'hFFFF_FFFF, "model saturation");

    // pass-through counts
    cnt_stream_drop = $urandom;
    linkup_cycles   = $urandom;
    cnt_sb_retx     = $urandom;
    wait_mirror();
    access_checked(1'b0, REG_CNT_DROP, 0, 4'h0);
    access_checked(1'b0, REG_LINKUP_CYCLES, 0, 4'h0);
    access_checked(1'b0, REG_CNT_SB_RETX, 0, 4'h0);
  endtask

  task automatic randomize_status();
    @(posedge link_clk);
    state   <= train_state_e'($urandom_range(13, 0));
    rate    <= rate_e'($urandom_range(3, 0));
    latency <= MF_W'($urandom);
    tx_map  <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
    rx_map  <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
    sb_up   <= $urandom_range(1, 0);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_stat[lane] <= lane_stat_t'({$urandom, $urandom});
    end
    if (BONDED) begin
      m1_tx_map <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
      m1_rx_map <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
      tx_place  <= place_e'($urandom_range(2, 0));
      rx_place  <= place_e'($urandom_range(2, 0));
      active    <= $urandom_range(1, 0);
      for (int lane = 0; lane < LANES; lane++) begin
        m1_lane_stat[lane] <= lane_stat_t'({$urandom, $urandom});
      end
    end
    @(posedge link_clk);
  endtask

  task automatic test_status();
    realtime start;
    int unsigned rdata;
    bit error;
    train_state_e target;
    irq_known = 1'b0;
    repeat (4) begin
      randomize_status();
      wait_mirror();
      for (int unsigned addr = REG_STATUS; addr <= REG_TX_FAIL2; addr += 4) begin
        access_checked(1'b0, addr, 0, 4'h0);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        access_checked(1'b0, REG_LANE_BASE + 4 * lane, 0, 4'h0);
      end
      if (BONDED) begin
        foreach (bond_addr[index]) access_checked(1'b0, bond_addr[index], 0, 4'h0);
      end
    end

    // mirror delay of a state change
    repeat (6) begin
      target = train_state_e'((state + 1) % 14);
      @(posedge link_clk);
      state <= target;
      start = $realtime;
      do begin
        apb(1'b0, REG_STATUS, 0, 4'h0, rdata, error);
      end while (rdata[4:0] != target && $realtime - start < 2us);
      check(
          $realtime - start <= MIRROR_SB_CLOCKS * 7.5ns + MIRROR_LINK_CLOCKS * link_period
            + 3 * 7.5ns,
          $sformatf("status mirror took %0t", $realtime - start));
    end
  endtask

  task automatic clear_irq();
    wait_mirror();
    write_checked(REG_IRQ_STATUS, irq_all());
    model_irq = '0;
    irq_known = 1'b1;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
  endtask

  task automatic expect_irq(input logic [IRQ_W-1:0] expected, input string what);
    wait_mirror();
    model_irq = expected;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    check(irq == |(expected & IRQ_W'(model_value[REG_IRQ_ENABLE])), {"o_irq after ", what});
  endtask

  task automatic test_irq();
    write_checked(REG_IRQ_ENABLE, $urandom);
    active       <= 1'b0;
    failed       <= 1'b0;
    offset_small <= 1'b0;
    clear_irq();

    @(posedge link_clk);
    active <= 1'b1;
    expect_irq(IRQ_W'(tb_regs_const(4)), "link up");
    write_checked(REG_IRQ_STATUS, tb_regs_const(4));
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    @(posedge link_clk);
    active <= 1'b0;
    expect_irq(IRQ_W'(tb_regs_const(5)), "link down");
    @(posedge link_clk);
    failed <= 1'b1;
    expect_irq(IRQ_W'(tb_regs_const(5) | tb_regs_const(6)), "failed");
    @(posedge link_clk);
    offset_small <= 1'b1;
    expect_irq(IRQ_W'(tb_regs_const(5) | tb_regs_const(6) | tb_regs_const(7)), "offset small");
    pulse_event(0);
    expect_irq(IRQ_W'(tb_regs_const(5) | tb_regs_const(6) | tb_regs_const(7) | tb_regs_const(8)),
               "crc error");
    @(posedge link_clk);
    failed <= 1'b0;
    @(posedge link_clk);
    offset_small <= 1'b0;

    // enable follows at once
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      write_checked(REG_IRQ_ENABLE, 1 << bit_index);
      @(posedge sb_clk);
      check(irq == model_irq[bit_index], "o_irq does not follow the enable");
    end

    // a one-cycle active pulse records both edges
    clear_irq();
    @(posedge link_clk);
    active <= 1'b1;
    @(posedge link_clk);
    active <= 1'b0;
    expect_irq(IRQ_W'(tb_regs_const(4) | tb_regs_const(5)), "one-cycle active");
  endtask

  // CRC_ERR is recorded for either stack, and only for a bad CRC
  task automatic test_bond_irq();
    clear_irq();
    pulse_event(C_S1_REPLAY);
    pulse_event(C_S1_TIMER);
    pulse_event(C_S1_LATE);
    expect_irq('0, "stack 1 replay, timer and late events");
    pulse_event(C_S1_CRC);
    expect_irq(IRQ_W'(tb_regs_const(8)), "stack 1 crc error");
    write_checked(REG_IRQ_STATUS, tb_regs_const(8));
    model_irq = '0;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    @(posedge link_clk);
    ev_crc    <= 1'b1;
    s1_ev_crc <= 1'b1;
    @(posedge link_clk);
    ev_crc    <= 1'b0;
    s1_ev_crc <= 1'b0;
    expect_irq(IRQ_W'(tb_regs_const(8)), "crc error on both stacks at once");
    clear_irq();
  endtask

  // every stack 1 counter saturates on its own events alone, and a clear empties both stacks
  task automatic test_bond_counters();
    // cleared first, because the forced values must not move a counter down
    write_checked(REG_CTRL, tb_regs_const(1));
    wait_mirror();
    read_counters();
    @(negedge link_clk);
    force u_dut.u_link.cnt_crc_r = {MODULES{32'hFFFF_FFFD}};
    force u_dut.u_link.cnt_replay_r = {MODULES{32'hFFFF_FFFD}};
    force u_dut.u_link.cnt_timer_r = {MODULES{32'hFFFF_FFFD}};
    force u_dut.u_link.cnt_late_r = {MODULES{32'hFFFF_FFFD}};
    @(negedge link_clk);
    release u_dut.u_link.cnt_crc_r;
    release u_dut.u_link.cnt_replay_r;
    release u_dut.u_link.cnt_timer_r;
    release u_dut.u_link.cnt_late_r;
    for (int k = 0; k < 4; k++) begin
      model_count[C_CRC+k]    = 32'hFFFF_FFFD;
      model_count[C_S1_CRC+k] = 32'hFFFF_FFFD;
    end
    for (int k = C_S1_CRC; k <= C_S1_LATE; k++) begin
      repeat (4) pulse_event(k);
    end
    pulse_event(C_CRC);
    wait_mirror();
    read_counters();
    for (int k = C_S1_CRC; k <= C_S1_LATE; k++) begin
      check(model_count[k] == 64'hFFFF_FFFF, "model saturation of a stack 1 counter");
    end
    check(model_count[C_CRC] == 64'hFFFF_FFFE, "stack 0 counted stack 1's events");

    write_checked(REG_CTRL, tb_regs_const(1));
    wait_mirror();
    read_counters();
    events_on = 1'b1;
    repeat (100) @(posedge link_clk);
    events_on = 1'b0;
    wait_mirror();
    read_counters();
  endtask

  // the placement and module 1 widths follow the link while it is active and hold through
  // training, while module 1's failed lanes follow at once
  task automatic test_bond_place();
    place_e places[3] = '{PLACE_SPLIT, PLACE_M0, PLACE_M1};
    check(tb_regs_const(10) == PLACE_SPLIT && tb_regs_const(11) == PLACE_M0
          && tb_regs_const(12) == PLACE_M1, "placement codes of the header");
    foreach (places[index]) begin
      @(posedge link_clk);
      active    <= 1'b0;
      tx_place  <= places[index];
      rx_place  <= places[(index+1)%3];
      m1_tx_map <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
      m1_rx_map <= {width_e'($urandom_range(3, 0)), {$urandom, $urandom, $urandom}};
      wait_mirror();
      for (int unsigned addr = REG_BOND_STATUS; addr <= REG_M1_TX_FAIL2; addr += 4) begin
        access_checked(1'b0, addr, 0, 4'h0);
      end
      check(bond_held != bond_live() || index == 0, "placement test made no change");
      @(posedge link_clk);
      active <= 1'b1;
      wait_mirror();
      access_checked(1'b0, REG_BOND_STATUS, 0, 4'h0);
      @(posedge link_clk);
      active <= 1'b0;
      wait_mirror();
      access_checked(1'b0, REG_BOND_STATUS, 0, 4'h0);
    end
    clear_irq();
  endtask

  task automatic test_link_reset();
    link_cfg_t   expected;
    int unsigned pulses;
    int unsigned count;
    write_checked(REG_CFG_OFFSET, $urandom);
    write_checked(REG_CFG_DWELL, $urandom);
    if (CRYPT) begin
      write_checked(REG_CRYPT_CFG, $urandom);
      write_checked(REG_CRYPT_MATCH, $urandom);
    end
    expected = expected_cfg();
    @(posedge link_clk);
    active <= 1'b1;
    wait_mirror();
    clear_irq();
    events_on = 1'b1;
    repeat (50) @(posedge link_clk);
    events_on = 1'b0;
    pulses = retrain_pulses;

    // link domain reset in mid-traffic, with an event in its first cycle and a setting written
    // while the mirror launched before the reset is still held in the crossing
    fork
      link_reset(1'b1);
      begin
        @(negedge link_rst_n);
        active <= 1'b0;
        repeat (RESET_CLOCKS * 2) @(posedge link_clk);
        write_checked(REG_CFG_DWELL, $urandom);
        expected = expected_cfg();
      end
    join
    count = 0;
    @(negedge link_clk);
    while (count < int'(MIRROR_SB_CLOCKS * 7.5ns / link_period) + 20 && cfg_pending != expected) begin
      check(cfg_pending == LINK_CFG_DEFAULT, $sformatf(
            "settings other than the defaults or the last written in the link domain %0d clocks after link reset",
            count));
      check(crypt_cfg == CRYPT_CFG_DEFAULT && crypt_match == CRYPT_MATCH_DEFAULT, $sformatf(
            "crypto settings other than the defaults in the link domain %0d clocks after link reset",
            count));
      @(negedge link_clk);
      count++;
    end
    check(cfg_pending == expected,
          "settings not in the link domain 16 sideband clocks plus 20 link clocks after link reset");
    if (CRYPT) begin
      check(crypt_cfg == expected_crypt_cfg() && crypt_match == expected_crypt_match(),
            "crypto settings not in the link domain with the others after link reset");
    end
    wait_mirror();
    check(retrain_pulses == pulses, "link reset caused a retrain pulse");
    model_irq[IRQ_LINK_DOWN] = 1'b1;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    read_counters();

    // a retrain after the link reset still works
    write_checked(REG_CTRL, tb_regs_const(0));
    wait_mirror();
    check(retrain_pulses == pulses + 1, "retrain after link reset");
  endtask

  task automatic test_sb_reset();
    int unsigned pulses;
    int unsigned switches;
    switches = switch_pulses;
    write_checked(REG_CTRL, tb_regs_const(0));
    write_checked(REG_CFG_WEIGHT, $urandom);
    write_checked(REG_IRQ_ENABLE, 32'h3F);
    wait_mirror();
    pulses = retrain_pulses;

    // reset in mid-traffic, first access a read of the id
    fork
      begin
        events_on = 1'b1;
        repeat (100) @(posedge link_clk);
        events_on = 1'b0;
      end
      sb_reset_first_access(1'b0, REG_ID, 0);
    join
    wait_mirror();
    wait_mirror();
    check(retrain_pulses == pulses, "sideband reset caused a retrain pulse");
    check(cfg_pending == LINK_CFG_DEFAULT,
          "settings not back to reset values after sideband reset");
    check(crypt_cfg == CRYPT_CFG_DEFAULT && crypt_match == CRYPT_MATCH_DEFAULT,
          "crypto settings not back to reset values after sideband reset");
    irq_known = 1'b0;
    foreach (reg_addr[index]) begin
      if (reg_addr[index] != REG_IRQ_STATUS) access_checked(1'b0, reg_addr[index], 0, 4'h0);
    end
    clear_irq();

    // first access a write, then a retrain in the first cycle after reset
    sb_reset_first_access(1'b1, REG_CFG_OFFSET, $urandom);
    wait_mirror();
    check(cfg_pending == expected_cfg(), "write in the first cycle after sideband reset");
    pulses = retrain_pulses;
    sb_reset_first_access(1'b1, REG_CTRL, tb_regs_const(0));
    wait_mirror();
    wait_mirror();
    check(retrain_pulses == pulses + 1, "retrain in the first cycle after sideband reset");
    check(cfg_pending == LINK_CFG_DEFAULT, "settings after the retrain in the first cycle");
    check(switch_pulses == switches, "sideband reset caused a key switch request");
  endtask

  // remote access window
  task automatic remote_response(input bit timeout, input bit error, input int unsigned rdata);
    @(posedge sb_clk);
    rra_rsp_valid <= 1'b1;
    rra_rsp       <= '{timeout: timeout, error: error, rdata: rdata};
    @(posedge sb_clk);
    rra_rsp_valid <= 1'b0;
  endtask

  task automatic accept_request(input rra_req_t expected);
    int unsigned wait_cycles;
    int unsigned hold;
    wait_cycles = 0;
    while (!rra_valid && wait_cycles < 4) begin
      @(posedge sb_clk);
      wait_cycles++;
    end
    check(rra_valid, "remote request not presented");
    check(rra_req == expected, "remote request differs from the window");
    hold = $urandom_range(5, 0);
    repeat (hold) begin
      @(posedge sb_clk);
      check(rra_valid && rra_req == expected, "remote request not held until ready");
    end
    rra_ready <= 1'b1;
    @(posedge sb_clk);
    rra_ready <= 1'b0;
    @(posedge sb_clk);
    check(!rra_valid, "remote request still presented after ready");
  endtask

  task automatic test_remote_window();
    clear_irq();
    repeat (12) begin
      rra_req_t expected;
      bit timeout;
      bit error;
      int unsigned rdata;
      expected.write = $urandom_range(1, 0);
      expected.addr  = APB_ADDR_W'($urandom);
      expected.wdata = $urandom;
      write_checked(REG_RMT_ADDR, expected.addr);
      write_checked(REG_RMT_WDATA, expected.wdata);
      write_checked(REG_RMT_CTRL, tb_regs_const(2) | (expected.write ? tb_regs_const(3) : 0));
      model_rmt_status = tb_regs_rmt_status(1, 0, 0, 0);
      access_checked(1'b0, REG_RMT_STATUS, 0, 4'h0);
      accept_request(expected);

      // window writes while busy do not touch the access
      write_checked(REG_RMT_ADDR, $urandom);
      write_checked(REG_RMT_CTRL, tb_regs_const(2) | tb_regs_const(3));
      access_checked(1'b0, REG_RMT_STATUS, 0, 4'h0);
      apb_idle(4);
      check(!rra_valid, "START while busy started an access");

      case ($urandom_range(
          3, 0
      ))
        0: {timeout, error} = 2'b10;
        1: {timeout, error} = 2'b01;
        2: {timeout, error} = 2'b11;
        default: {timeout, error} = 2'b00;
      endcase
      rdata = $urandom;
      remote_response(timeout, error, rdata);
      model_rmt_status = tb_regs_rmt_status(0, !timeout && !error, timeout, error && !timeout);
      if (!expected.write && !timeout && !error) model_rmt_rdata = rdata;
      model_irq[IRQ_REMOTE_DONE] = 1'b1;
      access_checked(1'b0, REG_RMT_STATUS, 0, 4'h0);
      access_checked(1'b0, REG_RMT_RDATA, 0, 4'h0);
      access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
      write_checked(REG_IRQ_STATUS, tb_regs_const(9));
    end
  endtask

  // a w1c write in the cycle the same cause is recorded leaves it set
  task automatic test_w1c_same_cycle();
    rra_req_t expected;
    int unsigned rdata;
    bit error;
    clear_irq();
    expected = '{
        write: 1'b0,
        addr: APB_ADDR_W'(model_value[REG_RMT_ADDR]),
        wdata: model_value[REG_RMT_WDATA]
    };
    write_checked(REG_RMT_CTRL, tb_regs_const(2));
    accept_request(expected);
    apb_setup(1'b1, REG_IRQ_STATUS, tb_regs_const(9), 4'hF);
    apb_enable();
    rra_rsp_valid = 1'b1;
    rra_rsp       = '{timeout: 1'b0, error: 1'b0, rdata: 32'h1234_5678};
    apb_finish(rdata, error);
    rra_rsp_valid <= 1'b0;
    check(!error, "w1c write failed");
    model_rmt_status = tb_regs_rmt_status(0, 1, 0, 0);
    model_rmt_rdata = 32'h1234_5678;
    model_irq[IRQ_REMOTE_DONE] = 1'b1;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    access_checked(1'b0, REG_RMT_RDATA, 0, 4'h0);
    write_checked(REG_IRQ_STATUS, tb_regs_const(9));
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
  endtask

  // incoming remote accesses from the partner
  task automatic remote_in(input rra_req_t request, output int unsigned rdata);
    int unsigned wait_cycles;
    @(posedge sb_clk);
    rri_valid <= 1'b1;
    rri_req   <= request;
    @(posedge sb_clk);
    rri_valid <= 1'b0;
    wait_cycles = 0;
    while (!rri_rsp_valid && wait_cycles < 4) begin
      @(posedge sb_clk);
      wait_cycles++;
    end
    check(rri_rsp_valid, "no answer to a remote access");
    rdata = rri_rdata;
    @(posedge sb_clk);
    check(!rri_rsp_valid, "remote answer longer than one cycle");
  endtask

  task automatic test_remote_in();
    bit error;
    int unsigned rdata;
    int unsigned expected;
    int unsigned pulses;
    clear_irq();
    repeat (REMOTE_OPS) begin
      rra_req_t request;
      if ($urandom_range(5, 0) == 0) request.addr = APB_ADDR_W'(random_unmapped());
      else request.addr = APB_ADDR_W'(reg_addr[$urandom_range(reg_addr.size()-1, 0)]);
      if (request.addr == REG_CTRL) request.addr = REG_CFG_OFFSET;
      request.write = $urandom_range(1, 0);
      request.wdata = $urandom;
      void'(expected_read(request.addr, 1'b1, expected));
      remote_in(request, rdata);
      if (request.write) begin
        check(rdata == 0, "remote write answered with data");
        void'(model_write(request.addr, request.wdata, 4'hF, 1'b1));
      end else begin
        check(rdata == expected, $sformatf(
              "remote read 0x%03h = 0x%08h, expected 0x%08h", request.addr, rdata, expected));
      end
      if ($urandom_range(3, 0) == 0) access_checked(1'b0, request.addr, 0, 4'h0);
    end
    check(!rra_valid, "a remote write started an access");

    // a remote retrain request
    pulses = retrain_pulses;
    remote_in('{write: 1'b1, addr: REG_CTRL, wdata: tb_regs_const(0)}, rdata);
    wait_mirror();
    check(retrain_pulses == pulses + 1, "remote retrain request");

    // apb write and remote write in one cycle: apb first, remote second
    apb_setup(1'b1, REG_CFG_OFFSET, 32'h11, 4'hF);
    rri_valid = 1'b1;
    rri_req   = '{write: 1'b1, addr: REG_CFG_OFFSET, wdata: 32'h22};
    apb_enable();
    rri_valid = 1'b0;
    apb_finish(rdata, error);
    @(posedge sb_clk);
    check(!rri_rsp_valid, "remote write served in the apb access phase");
    @(posedge sb_clk);
    check(rri_rsp_valid, "remote write not served after the apb access");
    model_value[REG_CFG_OFFSET] = 32'h22;
    access_checked(1'b0, REG_CFG_OFFSET, 0, 4'h0);

    // remote read pending in an apb write's access phase sees the write
    apb_setup(1'b1, REG_CFG_OFFSET, 32'h33, 4'hF);
    rri_valid = 1'b1;
    rri_req   = '{write: 1'b0, addr: REG_CFG_OFFSET, wdata: 32'h0};
    apb_enable();
    rri_valid = 1'b0;
    apb_finish(rdata, error);
    repeat (2) @(posedge sb_clk);
    check(rri_rsp_valid && rri_rdata == 32'h33, "remote read did not see the apb write before it");
    model_value[REG_CFG_OFFSET] = 32'h33;
  endtask


  // reads in the first cycle after a reset
  typedef enum int {
    RESET_SB,
    RESET_LINK,
    RESET_BOTH
  } reset_kind_e;

  int unsigned status_addr[$];

  function automatic void load_status_regs();
    for (int unsigned addr = REG_STATUS; addr <= REG_LINKUP_CYCLES; addr += 4) begin
      status_addr.push_back(addr);
    end
    status_addr.push_back(REG_IRQ_STATUS);
    status_addr.push_back(REG_RMT_STATUS);
    status_addr.push_back(REG_RMT_RDATA);
    if (CRYPT) begin
      for (int unsigned addr = REG_CRYPT_STATUS; addr <= REG_CNT_EPOCH; addr += 4) begin
        status_addr.push_back(addr);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      status_addr.push_back(REG_LANE_BASE + 4 * lane);
    end
    if (BONDED) begin
      foreach (bond_addr[index]) status_addr.push_back(bond_addr[index]);
    end
  endfunction

  // Before the first mirror that follows a reset, every mirrored register reads zero. SB_UP and
  // REG_CNT_SB_RETX come from the sideband, and the window and interrupt status keep their values
  // unless the sideband domain was reset.
  function automatic int unsigned first_read_value(input int unsigned addr,
                                                   input reset_kind_e kind);
    bit sb_domain_reset;
    sb_domain_reset = kind != RESET_LINK;
    case (addr)
      REG_STATUS: return tb_regs_status(0, 0, 0, 0, 0, sb_up, 0, 0);
      REG_CNT_SB_RETX: return cnt_sb_retx;
      REG_IRQ_STATUS: return sb_domain_reset ? 0 : model_irq;
      REG_RMT_STATUS: return sb_domain_reset ? 0 : model_rmt_status;
      REG_RMT_RDATA: return sb_domain_reset ? 0 : model_rmt_rdata;
      default: return 0;
    endcase
  endfunction

  task automatic set_status_nonzero();
    @(posedge link_clk);
    state        <= train_state_e'($urandom_range(13, 1));
    active       <= 1'b1;
    failed       <= 1'b1;
    rate         <= rate_e'($urandom_range(3, 1));
    latency      <= MF_W'($urandom_range(255, 1));
    offset_small <= 1'b1;
    tx_map       <= {width_e'($urandom_range(3, 1)), {$urandom, $urandom, $urandom | 32'h1}};
    rx_map       <= {width_e'($urandom_range(3, 1)), {$urandom, $urandom, $urandom | 32'h1}};
    for (int lane = 0; lane < LANES; lane++) begin
      lane_stat[lane] <= lane_stat_t'({$urandom, $urandom | 32'h1});
    end
    linkup_cycles   <= $urandom | 32'h1;
    cnt_stream_drop <= $urandom | 32'h1;
    if (CRYPT) crypt_status <= crypt_status_t'({$urandom, $urandom, $urandom | 32'h1});
    if (BONDED) begin
      tx_place  <= PLACE_M1;
      rx_place  <= PLACE_M0;
      m1_tx_map <= {width_e'($urandom_range(3, 1)), {$urandom, $urandom, $urandom | 32'h1}};
      m1_rx_map <= {width_e'($urandom_range(3, 1)), {$urandom, $urandom, $urandom | 32'h1}};
      for (int lane = 0; lane < LANES; lane++) begin
        m1_lane_stat[lane] <= lane_stat_t'({$urandom, $urandom | 32'h1});
      end
    end
    @(posedge link_clk);
  endtask

  task automatic count_events();
    events_on = 1'b1;
    repeat (40) @(posedge link_clk);
    events_on = 1'b0;
    repeat (2) @(posedge link_clk);
    pulse_event(0);
    pulse_event(1);
    if (CRYPT) begin
      pulse_crypt('{integrity: 1'b1, epoch_checked: 1'b1, default: 1'b0});
    end
    if (BONDED) begin
      for (int k = C_S1_CRC; k <= C_S1_LATE; k++) pulse_event(k);
    end
    wait_mirror();
  endtask

  // the bonded build's addresses read as unmapped addresses in the x64 build, and the
  // neighbours of the new ranges stay unmapped in both builds
  task automatic test_bond_unmapped();
    int unsigned edges[$] = '{
        12'h0A6,
        12'h0D8,
        12'h0FC,
        12'h2FC,
        12'h301,
        12'h302,
        12'h303,
        12'h40D,
        12'h410,
        12'h500
    };
    int unsigned rdata;
    int unsigned expected;
    if (!BONDED) begin
      foreach (bond_addr[index]) begin
        check(!is_mapped(bond_addr[index]), "bonded address in the x64 register table");
        access_checked(1'b0, bond_addr[index], 0, 4'h0);
        access_checked(1'b1, bond_addr[index], $urandom, 4'hF);
      end
    end
    foreach (edges[index]) begin
      check(!is_mapped(edges[index]), "neighbour of a bonded range in the register table");
      access_checked(1'b0, edges[index], 0, 4'h0);
      access_checked(1'b1, edges[index], $urandom, 4'($urandom));
    end

    // the partner sees the same map
    repeat (12) begin
      rra_req_t request;
      request.addr  = APB_ADDR_W'(bond_addr[$urandom_range(bond_addr.size()-1, 0)]);
      request.write = 1'b0;
      request.wdata = '0;
      void'(expected_read(request.addr, 1'b1, expected));
      remote_in(request, rdata);
      check(rdata == expected, $sformatf(
            "remote read 0x%03h = 0x%08h, expected 0x%08h", request.addr, rdata, expected));
    end
  endtask

  // a finished remote read, so the window and REMOTE_DONE hold something other than reset values
  task automatic fill_window();
    rra_req_t expected;
    int unsigned rdata;
    expected = '{
        write: 1'b0,
        addr: APB_ADDR_W'(model_value[REG_RMT_ADDR]),
        wdata: model_value[REG_RMT_WDATA]
    };
    write_checked(REG_RMT_CTRL, tb_regs_const(2));
    accept_request(expected);
    rdata = $urandom | 32'h1;
    remote_response(1'b0, 1'b0, rdata);
    model_rmt_status = tb_regs_rmt_status(0, 1, 0, 0);
    model_rmt_rdata = rdata;
    model_irq = IRQ_W'(tb_regs_const(9));
    write_checked(REG_IRQ_STATUS, ~tb_regs_const(9));
    irq_known = 1'b1;
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
  endtask

  task automatic assert_resets(input reset_kind_e kind);
    @(posedge link_clk);
    if (kind != RESET_SB) begin
      link_rst_n <= 1'b0;
      foreach (model_count[k]) model_count[k] = 0;
    end
    @(negedge sb_clk);
    if (kind != RESET_LINK) begin
      sb_rst_n    = 1'b0;
      sb_up       = 1'b0;
      cnt_sb_retx = '0;
      model_reset_sb();
    end
    repeat (RESET_CLOCKS) @(negedge sb_clk);
    repeat (RESET_CLOCKS) @(posedge link_clk);
  endtask

  // The setup phase is placed in the last reset cycle and the access phase in the first cycle
  // after it. A link reset is released at the first link clock edge from the setup edge on.
  task automatic release_and_read(input reset_kind_e kind, input bit link_last,
                                  input int unsigned addr, output int unsigned rdata,
                                  output bit error);
    realtime setup_edge;
    if (kind == RESET_BOTH && link_last) begin
      @(negedge sb_clk);
      sb_rst_n = 1'b1;
      repeat ($urandom_range(6, 2)) @(negedge sb_clk);
    end
    if (kind == RESET_BOTH && !link_last) begin
      @(posedge link_clk);
      link_rst_n <= 1'b1;
      repeat ($urandom_range(6, 2)) @(negedge sb_clk);
    end
    apb_setup(1'b0, addr, 0, 4'h0);
    setup_edge = $realtime + 3.75ns;
    fork
      begin
        if (kind == RESET_LINK || link_last) begin
          do @(posedge link_clk); while ($realtime < setup_edge);
          link_rst_n <= 1'b1;
        end
      end
      begin
        @(negedge sb_clk);
        if (kind != RESET_LINK && !link_last) sb_rst_n = 1'b1;
        penable = 1'b1;
      end
    join
    apb_finish(rdata, error);
  endtask

  task automatic check_after_mirror(input int unsigned addr, input string what);
    int unsigned rdata;
    int unsigned expected;
    bit error;
    wait_mirror();
    case (addr)
      REG_CNT_SB_RETX: expected = cnt_sb_retx;
      REG_IRQ_STATUS: return;
      REG_RMT_STATUS: expected = model_rmt_status;
      REG_RMT_RDATA: expected = model_rmt_rdata;
      default: expected = mirror_value(addr);
    endcase
    apb(1'b0, addr, 0, 4'h0, rdata, error);
    check(!error && rdata == expected, $sformatf(
          "%s: read 0x%03h after the first mirror = 0x%08h, expected 0x%08h", what, addr, rdata,
          expected));
  endtask

  task automatic test_reset_reads();
    string names[3] = '{"sideband reset", "link reset", "sideband and link reset"};
    load_status_regs();
    set_status_nonzero();
    count_events();
    for (int kind_index = 0; kind_index < 3; kind_index++) begin
      reset_kind_e kind;
      kind = reset_kind_e'(kind_index);
      foreach (status_addr[index]) begin
        int unsigned addr;
        int unsigned rdata;
        int unsigned expected;
        bit error;
        bit link_last;
        string what;
        addr = status_addr[index];
        link_last = kind == RESET_BOTH && $urandom_range(1, 0);
        what = {names[kind_index], link_last ? ", link released last" : ""};

        // state to be cleared or held
        if (kind != RESET_SB) count_events();
        if (addr == REG_IRQ_STATUS || addr == REG_RMT_STATUS || addr == REG_RMT_RDATA) begin
          fill_window();
        end
        @(posedge sb_clk);
        sb_up       <= 1'b1;
        cnt_sb_retx <= $urandom | 32'h1;
        @(posedge sb_clk);

        assert_resets(kind);
        expected = first_read_value(addr, kind);
        release_and_read(kind, link_last, addr, rdata, error);
        check(!error && rdata == expected, $sformatf(
              "%s: read 0x%03h in the first cycle after it = 0x%08h, expected 0x%08h", what,
              addr, rdata, expected));
        irq_known = 1'b0;
        check_after_mirror(addr, what);
      end
    end
  endtask

  // crypto build
  task automatic pulse_crypt(input crypt_event_t pulse);
    @(posedge link_clk);
    crypt_event <= pulse;
    @(posedge link_clk);
    crypt_event <= '0;
  endtask

  // The crypto addresses read as unmapped addresses in the other builds. In the crypto build
  // words 9 to 15 of a set and the neighbours of the new ranges are unmapped.
  task automatic test_crypt_unmapped();
    int unsigned edges[$] = '{12'h5FC, 12'h61C, 12'h620, 12'h7FC, 12'h801, 12'h822, 12'hC00};
    int unsigned addr;
    int unsigned reset_value;
    int unsigned mask;
    int kind;
    if (!CRYPT) begin
      for (int index = 0; index < tb_regs_crypt_count(); index++) begin
        tb_regs_crypt_entry(index, addr, reset_value, mask, kind);
        check(!is_mapped(addr), "crypto address in the register table of another build");
        access_checked(1'b0, addr, 0, 4'h0);
        access_checked(1'b1, addr, $urandom, 4'hF);
      end
      check(key_wr_valid === 1'b0 && switch_req === '0, "crypto output moved in another build");
    end
    for (int unsigned set_index = 0; set_index < KEY_SETS; set_index++) begin
      edges.push_back(REG_CRYPT_KEY_BASE + 64 * set_index + 4 * $urandom_range(15, 9));
    end
    foreach (edges[index]) begin
      check(!is_mapped(edges[index]), "neighbour of a crypto range in the register table");
      access_checked(1'b0, edges[index], 0, 4'h0);
      access_checked(1'b1, edges[index], $urandom, 4'($urandom));
    end
  endtask

  task automatic test_crypt_cfg();
    int unsigned fields_addr[2] = '{REG_CRYPT_CFG, REG_CRYPT_MATCH};
    int unsigned pulses;
    wait_mirror();
    check(crypt_cfg == expected_crypt_cfg() && crypt_match == expected_crypt_match(),
          "crypto settings differ from the registers");
    repeat (8) begin
      access_checked(1'b1, fields_addr[$urandom_range(1, 0)], $urandom, 4'($urandom));
      wait_mirror();
      check(crypt_cfg == expected_crypt_cfg() && crypt_match == expected_crypt_match(),
            "crypto settings not updated within the mirror bound");
    end

    // a retrain carries the crypto settings written before it
    repeat (4) begin
      write_checked(fields_addr[$urandom_range(1, 0)], $urandom);
      pulses = retrain_pulses;
      write_checked(REG_CTRL, tb_regs_const(0));
      wait_mirror();
      check(retrain_pulses == pulses + 1, "retrain pulse after a crypto setting");
      check(crypt_cfg_at_pulse == expected_crypt_cfg()
            && crypt_match_at_pulse == expected_crypt_match(),
            "crypto settings at the retrain pulse are not those written before");
    end
  endtask

  task automatic test_crypt_switch();
    stream_mask_t first;
    stream_mask_t second;
    int unsigned pulses;
    int unsigned rdata;
    repeat (6) begin
      first = stream_mask_t'($urandom_range(15, 1));
      switch_seen = '0;
      pulses = switch_pulses;
      write_checked(REG_CRYPT_CTRL, first);
      wait_mirror();
      check(switch_pulses == pulses + 1 && switch_seen == first, $sformatf(
            "switch request 0x%0h gave %0d pulses of 0x%0h", first, switch_pulses - pulses,
            switch_seen));
    end

    // requests faster than the mirror merge into one mask
    first = stream_mask_t'($urandom_range(15, 1));
    second = stream_mask_t'($urandom_range(15, 1));
    switch_seen = '0;
    pulses = switch_pulses;
    write_checked(REG_CRYPT_CTRL, first);
    write_checked(REG_CRYPT_CTRL, second);
    wait_mirror();
    wait_mirror();
    check(switch_pulses > pulses && switch_pulses <= pulses + 2 && switch_seen == (first | second),
          "two quick switch requests");

    // nothing without strobe on byte 0 or without a stream bit
    pulses = switch_pulses;
    access_checked(1'b1, REG_CRYPT_CTRL, 32'hF, 4'hE);
    write_checked(REG_CRYPT_CTRL, 32'hFFFF_FFF0);
    wait_mirror();
    check(switch_pulses == pulses, "switch request without a stream bit");

    // the partner's request acts as a local one
    switch_seen = '0;
    remote_in('{write: 1'b1, addr: REG_CRYPT_CTRL, wdata: 32'h5}, rdata);
    wait_mirror();
    check(switch_pulses == pulses + 1 && switch_seen == 4'h5, "remote switch request");

    // neither reset makes a request of the toggles left from before it
    pulses = switch_pulses;
    link_reset(1'b0);
    wait_mirror();
    wait_mirror();
    check(switch_pulses == pulses, "link reset caused a key switch request");
    sb_reset_first_access(1'b0, REG_ID, 0);
    wait_mirror();
    wait_mirror();
    check(switch_pulses == pulses, "sideband reset caused a key switch request");
    write_checked(REG_CRYPT_CTRL, 32'hA);
    wait_mirror();
    check(switch_pulses == pulses + 1, "switch request after both resets");
  endtask

  task automatic test_crypt_status();
    realtime start;
    int unsigned rdata;
    bit error;
    stream_mask_t target;
    repeat (6) begin
      @(posedge link_clk);
      crypt_status <= crypt_status_t'({$urandom, $urandom, $urandom});
      @(posedge link_clk);
      wait_mirror();
      for (int unsigned addr = REG_CRYPT_CFG; addr <= REG_CNT_EPOCH; addr += 4) begin
        access_checked(1'b0, addr, 0, 4'h0);
      end
    end

    // each field on its own, and the mirror delay
    for (int bit_index = 0; bit_index < $bits(crypt_status_t) - 32; bit_index++) begin
      @(posedge link_clk);
      crypt_status <= crypt_status_t'(74'(1) << bit_index);
      @(posedge link_clk);
      wait_mirror();
      access_checked(1'b0, REG_CRYPT_STATUS, 0, 4'h0);
      access_checked(1'b0, REG_CRYPT_KEYVALID, 0, 4'h0);
    end
    repeat (4) begin
      target = crypt_status.secure + 1'b1;
      @(posedge link_clk);
      crypt_status.secure <= target;
      start = $realtime;
      do begin
        apb(1'b0, REG_CRYPT_STATUS, 0, 4'h0, rdata, error);
      end while (rdata[3:0] != target && $realtime - start < 2us);
      check(
          $realtime - start <= MIRROR_SB_CLOCKS * 7.5ns + MIRROR_LINK_CLOCKS * link_period
            + 3 * 7.5ns,
          $sformatf("crypto status mirror took %0t", $realtime - start));
    end
  endtask

  // the epoch count of the status input is not read, REG_CNT_EPOCH counts the events
  task automatic test_crypt_counters();
    write_checked(REG_CTRL, tb_regs_const(1));
    wait_mirror();
    read_counters();
    repeat (3) pulse_crypt('{integrity: 1'b1, default: 1'b0});
    repeat (5) pulse_crypt('{epoch_checked: 1'b1, default: 1'b0});
    repeat (2) pulse_crypt('{key_refused: 1'b1, ctr_max: 1'b1, set_held: 1'b1, default: 1'b0});
    wait_mirror();
    check(model_count[C_INTEGRITY] == 3 && model_count[C_EPOCH] == 5, "crypto counter model");
    read_counters();

    @(negedge link_clk);
    force u_dut.u_link.cnt_integrity_r = 32'hFFFF_FFFD;
    force u_dut.u_link.cnt_epoch_r = 32'hFFFF_FFFD;
    @(negedge link_clk);
    release u_dut.u_link.cnt_integrity_r;
    release u_dut.u_link.cnt_epoch_r;
    model_count[C_INTEGRITY] = 32'hFFFF_FFFD;
    model_count[C_EPOCH] = 32'hFFFF_FFFD;
    repeat (5) pulse_crypt('{integrity: 1'b1, epoch_checked: 1'b1, default: 1'b0});
    wait_mirror();
    read_expect(REG_CNT_INTEGRITY, 32'hFFFF_FFFF, "saturated integrity counter");
    read_expect(REG_CNT_EPOCH, 32'hFFFF_FFFF, "saturated epoch counter");
    write_checked(REG_CTRL, tb_regs_const(1));
    wait_mirror();
    read_counters();
  endtask

  task automatic test_crypt_irq();
    crypt_event_t pulses[4] = '{
        '{integrity: 1'b1, default: 1'b0},
        '{set_held: 1'b1, default: 1'b0},
        '{ctr_max: 1'b1, default: 1'b0},
        '{key_refused: 1'b1, default: 1'b0}
    };
    int unsigned causes[4];
    int unsigned enable;
    for (int k = 0; k < 4; k++) causes[k] = tb_regs_const(14 + k);
    check(causes[0] == 1 << IRQ_INTEGRITY && causes[1] == 1 << IRQ_SET_HELD
          && causes[2] == 1 << IRQ_CTR_MAX && causes[3] == 1 << IRQ_KEY_REFUSED,
          "crypto causes of the header");
    clear_irq();
    enable = $urandom;
    write_checked(REG_IRQ_ENABLE, enable);
    foreach (pulses[k]) begin
      pulse_crypt(pulses[k]);
      wait_mirror();
      check(model_irq == causes[k], "crypto cause model");
      access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
      check(irq == ((causes[k] & enable & irq_all()) != 0), "o_irq after a crypto cause");

      // a clear without strobe on byte 2 leaves the cause
      access_checked(1'b1, REG_IRQ_STATUS, irq_all(), 4'hB);
      access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
      access_checked(1'b1, REG_IRQ_STATUS, causes[k], 4'h4);
      access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
      check(!irq, "o_irq after the crypto cause cleared");
    end

    // a checked epoch is counted but is no cause
    pulse_crypt('{epoch_checked: 1'b1, default: 1'b0});
    wait_mirror();
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);

    // every cause between two mirrors is recorded, and the enable follows at once
    @(posedge link_clk);
    crypt_event <= '{integrity: 1'b1, default: 1'b0};
    @(posedge link_clk);
    crypt_event <= '{key_refused: 1'b1, default: 1'b0};
    @(posedge link_clk);
    crypt_event <= '0;
    wait_mirror();
    access_checked(1'b0, REG_IRQ_STATUS, 0, 4'h0);
    for (int bit_index = IRQ_INTEGRITY; bit_index < IRQ_CRYPT_W; bit_index++) begin
      write_checked(REG_IRQ_ENABLE, 1 << bit_index);
      @(posedge sb_clk);
      check(irq == model_irq[bit_index], "o_irq does not follow a crypto enable");
    end
    clear_irq();
  endtask

  // key commits, wait until the key engine has taken every one the model expects
  task automatic wait_commits(input string what);
    realtime start;
    start = $realtime;
    while (key_expected.size() != 0 && $realtime - start < 50us) @(posedge sb_clk);
    check(key_expected.size() == 0, $sformatf("%s: %0d key commits not taken", what,
                                              key_expected.size()));
  endtask

  task automatic write_set(input int unsigned set_index, input bit commit);
    for (int word = 0; word < FIXED_WORD; word++) begin
      write_checked(REG_CRYPT_KEY_BASE + 64 * set_index + 4 * word, $urandom);
    end
    if (commit) write_checked(REG_CRYPT_KEY_BASE + 64 * set_index + 4 * FIXED_WORD, $urandom);
  endtask

  function automatic void shuffle_sets(output int unsigned sets[$]);
    sets = {};
    for (int unsigned set_index = 0; set_index < KEY_SETS; set_index++) begin
      sets.push_back(set_index);
    end
    sets.shuffle();
  endfunction

  task automatic test_key_commit();
    int unsigned sets[$];
    int unsigned taken;
    int unsigned rdata;
    commit_t lost;
    check(tb_regs_key_addr(1, 2, 1, 8) == REG_CRYPT_KEY_BASE + 12'h200 + 12'h100 + 12'h40 + 12'h20,
          "key window address of the header");

    // every set once, key byte k at bits 8k+7:8k
    shuffle_sets(sets);
    foreach (sets[index]) begin
      write_set(sets[index], 1'b1);
      wait_commits("one set");
    end

    // byte strobes merge into the staged words
    shuffle_sets(sets);
    repeat (4) begin
      for (int word = 0; word < FIXED_WORD; word++) begin
        repeat ($urandom_range(3, 1)) begin
          access_checked(1'b1, REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * word, $urandom,
                         4'($urandom));
        end
      end
      access_checked(1'b1, REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * FIXED_WORD, $urandom,
                     4'($urandom));
      wait_commits("byte strobes");
      void'(sets.pop_front());
    end

    // words 0 to 7 alone commit nothing, and reads of the window return 0
    taken = commits_taken;
    write_set(sets[0], 1'b0);
    for (int word = 0; word <= FIXED_WORD; word++) begin
      access_checked(1'b0, REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * word, 0, 4'h0);
    end
    wait_mirror();
    wait_mirror();
    check(commits_taken == taken && !key_wr_valid, "key words without the fixed field committed");
    write_checked(REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * FIXED_WORD, $urandom);
    wait_commits("fixed field after the key words");

    // the staged words clear once handed on, so a commit of the fixed field alone loads zeros
    write_checked(REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * FIXED_WORD, 0);
    wait_commits("fixed field alone");

    // a commit is held until the key engine is ready, and later commits keep their order
    ready_hold = 1'b1;
    shuffle_sets(sets);
    for (int index = 0; index < 6; index++) write_set(sets[index], 1'b1);
    repeat (4) wait_mirror();
    check(key_wr_valid && commits_taken == taken + 2, "first held commit not offered");
    repeat ($urandom_range(200, 0)) @(posedge link_clk);
    ready_hold = 1'b0;
    wait_commits("commits held until ready");

    // back to back with busy gaps of the key engine
    ready_gap_max = 60;
    shuffle_sets(sets);
    for (int index = 0; index < 12; index++) write_set(sets[index], 1'b1);
    wait_commits("commits with engine gaps");
    ready_gap_max = 0;

    // the partner reaches no key word
    shuffle_sets(sets);
    for (int word = 0; word <= FIXED_WORD; word++) begin
      remote_in('{write: 1'b1, addr: REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * word, wdata: $urandom},
                rdata);
      remote_in('{write: 1'b0, addr: REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * word, wdata: 0},
                rdata);
      check(rdata == 0, "remote read of a key word");
    end
    wait_mirror();
    check(key_expected.size() == 0 && !key_wr_valid, "remote write of a fixed field committed");
    write_checked(REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * FIXED_WORD, $urandom);
    wait_commits("commit after remote writes");

    // A link reset drops the commit held for the key engine, and the next one follows it.
    ready_hold = 1'b1;
    write_set(sets[1], 1'b1);
    repeat (3) wait_mirror();
    check(key_wr_valid, "commit not offered before the link reset");
    write_set(sets[2], 1'b1);
    link_reset(1'b0);
    lost = key_expected.pop_front();
    check(lost.set_index == sets[1], "commit order before the link reset");
    ready_hold = 1'b0;
    wait_commits("commit after the link reset");
  endtask

  // a sideband reset clears the staged words
  task automatic test_key_sb_reset();
    int unsigned sets[$];
    shuffle_sets(sets);
    write_set(sets[0], 1'b0);
    sb_reset_first_access(1'b1, REG_CRYPT_KEY_BASE + 64 * sets[0] + 4 * FIXED_WORD, $urandom);
    wait_commits("commit in the first cycle after a sideband reset");
  endtask

  // top
  initial begin
    load_table();
    load_bond_addr();
    model_reset_sb();
    foreach (model_count[k]) model_count[k] = 0;
    events_on = 1'b0;

    fork
      begin
        #4ms;
        $fatal(1, "tb_regs: watchdog");
      end
    join_none

    // power-on reset, first access in the first cycle after it
    repeat (RESET_CLOCKS * 4) @(posedge link_clk);
    link_rst_n <= 1'b1;
    sb_reset_first_access(1'b0, REG_ID, 0);

    if ($test$plusargs("test=reset_reads")) begin
      test_reset_reads();
    end else begin
      test_reset_values();
      test_read_only_and_unmapped();
      test_bond_unmapped();
      test_random_access();
      test_cfg_mirror();
      test_counters();
      test_status();
      test_irq();
      if (BONDED) begin
        test_bond_irq();
        test_bond_counters();
        test_bond_place();
      end
      // twice, so the retrain toggle meets the reset at both values
      test_link_reset();
      test_link_reset();
      test_remote_window();
      test_w1c_same_cycle();
      test_remote_in();
      test_sb_reset();
      test_crypt_unmapped();
      if (CRYPT) begin
        test_crypt_cfg();
        test_crypt_switch();
        test_crypt_status();
        test_crypt_counters();
        test_crypt_irq();
        test_key_commit();
        test_key_sb_reset();
      end
    end

    $display("tb_regs: %s, %0d checks, %0d errors, link clock %0t, %0d modules, crypto %0d",
             errors == 0 ? "PASS" : "FAIL", checks, errors, link_period, MODULES, CRYPTO);
    $finish;
  end

endmodule
