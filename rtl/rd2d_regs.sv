module rd2d_regs
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned MODULES = 1,
    parameter int unsigned CRYPTO  = 0
) (
    input  logic                                       i_sb_clk,
    input  logic                                       i_sb_rst_n,
    input  logic                                       i_link_clk,
    input  logic                                       i_link_rst_n,
    input  logic                                       i_apb_psel,
    input  logic                                       i_apb_penable,
    input  logic                                       i_apb_pwrite,
    input  logic          [APB_ADDR_W-1:0]             i_apb_paddr,
    input  logic          [          31:0]             i_apb_pwdata,
    input  logic          [           3:0]             i_apb_pstrb,
    // every register is open to every master, so the protection type is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [           2:0]             i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [          31:0]             o_apb_prdata,
    output logic                                       o_apb_pready,
    output logic                                       o_apb_pslverr,
    output logic                                       o_irq,
    output logic          [          15:0]             o_sb_timeout,
    input  logic                                       i_sb_up,
    input  logic          [          31:0]             i_cnt_sb_retx,
    output logic                                       o_rra_valid,
    output rra_req_t                                   o_rra_req,
    input  logic                                       i_rra_ready,
    input  logic                                       i_rra_rsp_valid,
    input  rra_rsp_t                                   i_rra_rsp,
    input  logic                                       i_rri_valid,
    input  rra_req_t                                   i_rri_req,
    output logic                                       o_rri_rsp_valid,
    output logic          [          31:0]             o_rri_rdata,
    output link_cfg_t                                  o_cfg_pending,
    output logic                                       o_cfg_seen,
    output logic                                       o_sw_retrain,
    input  train_state_e                               i_state,
    input  logic                                       i_active,
    input  logic                                       i_failed,
    input  rate_e                                      i_rate,
    input  lane_map_t     [   MODULES-1:0]             i_tx_map,
    input  lane_map_t     [   MODULES-1:0]             i_rx_map,
    input  place_e                                     i_tx_place,
    input  place_e                                     i_rx_place,
    input  logic          [      MF_W-1:0]             i_latency,
    input  logic                                       i_offset_small,
    input  lane_stat_t    [   MODULES-1:0][ LANES-1:0] i_lane_stat,
    input  logic          [   MODULES-1:0]             i_ev_crc,
    input  logic          [   MODULES-1:0]             i_ev_replay,
    input  logic          [   MODULES-1:0]             i_ev_timer,
    input  logic          [   MODULES-1:0]             i_ev_late,
    input  logic          [   MODULES-1:0][HELD_W-1:0] i_ev_held,
    input  logic                                       i_ev_retrain,
    input  logic          [          31:0]             i_linkup_cycles,
    input  logic          [          31:0]             i_cnt_stream_drop,
    output crypt_cfg_t                                 o_crypt_cfg,
    output crypt_match_t                               o_crypt_match,
    output stream_mask_t                               o_crypt_switch_req,
    input  crypt_status_t                              i_crypt_status,
    input  crypt_event_t                               i_crypt_event,
    output logic                                       o_key_wr_valid,
    // read in the crypto build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                       i_key_wr_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       o_key_wr_side,
    output stream_t                                    o_key_wr_stream,
    output logic                                       o_key_wr_set,
    output key_t                                       o_key_wr_key,
    output fixed_t                                     o_key_wr_fixed
);

  localparam logic [15:0] SB_TIMEOUT_DEFAULT = 16'd1024;

  // register field positions
  localparam int unsigned CTRL_RETRAIN = 0;
  localparam int unsigned CTRL_CNT_CLEAR = 1;
  localparam int unsigned RMT_CTRL_START = 0;
  localparam int unsigned RMT_CTRL_WRITE = 1;
  localparam int unsigned RMT_STAT_BUSY = 0;
  localparam int unsigned RMT_STAT_DONE = 1;
  localparam int unsigned RMT_STAT_TIMEOUT = 2;
  localparam int unsigned RMT_STAT_ERROR = 3;
  localparam logic [APB_ADDR_W-1:0] LANE_REGS_END = REG_LANE_BASE + APB_ADDR_W'(4 * LANES);
  localparam logic [APB_ADDR_W-1:0] M1_LANE_REGS_END = REG_M1_LANE_BASE + APB_ADDR_W'(4 * LANES);

  // the module 1 and stack 1 copies exist in the bonded build only
  localparam bit BONDED = MODULES > 1;
  localparam bit CRYPT = CRYPTO != 0;

  function automatic logic [31:0] lane_value(input lane_stat_t stat);
    logic [31:0] value;
    value              = '0;
    value[DCODE_W-1:0] = stat.code;
    value[8+:EYE_W]    = stat.window;
    value[16]          = stat.fail_sweep;
    value[17]          = stat.fail_corr;
    return value;
  endfunction

  // byte-strobed write merge
  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // sideband domain state
  link_cfg_t cfg_r;
  link_cfg_t cfg_nxt;
  logic [15:0] sb_timeout_r;
  logic [15:0] sb_timeout_nxt;
  logic retrain_req;
  logic clear_req;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [APB_ADDR_W-1:0] rmt_addr_r;
  logic [APB_ADDR_W-1:0] rmt_addr_nxt;
  logic [31:0] rmt_wdata_r;
  logic [31:0] rmt_wdata_nxt;
  logic rmt_write_r;
  logic rmt_write_nxt;
  logic rmt_busy;
  logic rmt_done;
  logic rmt_timeout;
  logic rmt_error;
  logic [31:0] rmt_rdata;
  logic rmt_start;
  logic rri_pending;
  rra_req_t rri_req;
  logic status_valid_r;
  logic status_active_r;

  // register access, shared by apb and remote requests
  logic apb_access;
  logic rri_access;
  logic access_remote;
  logic access_valid;
  logic access_write;
  logic [APB_ADDR_W-1:0] access_addr;
  logic [31:0] access_wdata;
  logic [3:0] access_strb;
  logic addr_mapped;
  logic addr_writable;
  logic addr_window;
  logic addr_lane;
  logic addr_m1_lane;
  logic addr_bond;
  logic addr_crypt;
  logic addr_crypt_writable;
  logic addr_key;
  logic [31:0] read_value;
  logic [31:0] crypt_read_value;
  logic [31:0] read_data;
  logic write_en;

  // crossings
  logic cfg_dst_valid;
  link_cfg_t cfg_dst;
  logic cfg_dst_first;
  logic cfg_dst_retrain_toggle;
  logic cfg_dst_clear_toggle;
  link_status_t link_status;
  bond_status_t link_bond;
  logic [IRQ_W-1:0] link_events;
  logic status_offer;
  logic status_src_ready;
  logic status_dst_valid;
  logic [IRQ_W-1:0] mirror_events;
  logic mirror_active;
  link_status_t snapshot;
  bond_status_t bond_snapshot;
  crypt_cfg_t crypt_cfg;
  crypt_match_t crypt_match;
  stream_mask_t switch_req;
  crypt_cfg_t crypt_cfg_dst;
  crypt_match_t crypt_match_dst;
  stream_mask_t switch_toggle_dst;
  crypt_status_t link_crypt;
  logic [31:0] link_cnt_integrity;
  logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] link_crypt_events;
  // read in the crypto build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] mirror_crypt_events;
  crypt_status_t crypt_snapshot;
  logic [31:0] cnt_integrity_snapshot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic crypt_irq;

  // access select
  assign apb_access = i_apb_psel && i_apb_penable;
  assign rri_access = rri_pending && !apb_access;
  assign access_remote = !apb_access;
  assign access_valid = apb_access || rri_access;
  assign access_write = apb_access ? i_apb_pwrite : rri_req.write;
  assign access_addr = apb_access ? i_apb_paddr : rri_req.addr;
  assign access_wdata = apb_access ? i_apb_pwdata : rri_req.wdata;
  assign access_strb = apb_access ? i_apb_pstrb : 4'hF;

  // address decode
  always_comb begin
    addr_mapped   = 1'b1;
    addr_writable = 1'b0;
    addr_window   = 1'b0;
    addr_lane     = 1'b0;
    addr_m1_lane  = 1'b0;
    addr_bond     = 1'b0;
    unique case (access_addr)
      REG_ID, REG_STATUS, REG_LATENCY, REG_RX_FAIL0, REG_RX_FAIL1, REG_RX_FAIL2,
      REG_TX_FAIL0, REG_TX_FAIL1, REG_TX_FAIL2, REG_CNT_CRC, REG_CNT_REPLAY, REG_CNT_TIMER,
      REG_CNT_LATE, REG_CNT_RETRAIN, REG_CNT_SB_RETX, REG_CNT_DROP, REG_LINKUP_CYCLES: begin
        addr_writable = 1'b0;
      end
      REG_CTRL, REG_CFG_LINK, REG_CFG_OFFSET, REG_CFG_WEIGHT, REG_CFG_DWELL, REG_CFG_EYE,
      REG_CFG_REPLAY, REG_CFG_TRAIN, REG_CFG_B_AGE, REG_CFG_SB, REG_IRQ_STATUS,
      REG_IRQ_ENABLE: begin
        addr_writable = 1'b1;
      end
      REG_RMT_ADDR, REG_RMT_WDATA, REG_RMT_CTRL: begin
        addr_writable = 1'b1;
        addr_window   = 1'b1;
      end
      REG_RMT_STATUS, REG_RMT_RDATA: begin
        addr_window = 1'b1;
      end
      default: begin
        addr_lane = access_addr >= REG_LANE_BASE && access_addr < LANE_REGS_END
            && access_addr[1:0] == 2'b00;
        addr_m1_lane = BONDED && access_addr >= REG_M1_LANE_BASE
            && access_addr < M1_LANE_REGS_END && access_addr[1:0] == 2'b00;
        addr_bond = BONDED && access_addr inside {REG_BOND_STATUS, REG_M1_RX_FAIL0,
            REG_M1_RX_FAIL1, REG_M1_RX_FAIL2, REG_M1_TX_FAIL0, REG_M1_TX_FAIL1, REG_M1_TX_FAIL2,
            REG_S1_CNT_CRC, REG_S1_CNT_REPLAY, REG_S1_CNT_TIMER, REG_S1_CNT_LATE, REG_CNT_HELD,
            REG_S1_CNT_HELD};
        addr_mapped = addr_lane || addr_m1_lane || addr_bond || addr_crypt;
        addr_writable = addr_crypt_writable;
      end
    endcase
  end

  // The window is not reachable from the partner, so a remote access cannot start another. Nor
  // are the key sets, which only local software loads.
  assign write_en = access_valid && access_write && addr_mapped && addr_writable
      && !(access_remote && (addr_window || addr_key));

  // read mux
  always_comb begin
    logic [LANE_IDX_W-1:0] lane;
    logic [LANE_IDX_W-1:0] m1_lane;
    lane = LANE_IDX_W'((access_addr - REG_LANE_BASE) >> 2);
    if (lane >= LANE_IDX_W'(LANES)) begin
      lane = '0;
    end
    m1_lane = LANE_IDX_W'((access_addr - REG_M1_LANE_BASE) >> 2);
    if (m1_lane >= LANE_IDX_W'(LANES)) begin
      m1_lane = '0;
    end
    read_value = '0;
    unique case (access_addr)
      REG_ID:            read_value = RD2D_ID_VALUE;
      REG_CTRL:          read_value = '0;
      REG_CFG_LINK: begin
        read_value[1:0] = cfg_r.rate;
        read_value[2]   = cfg_r.force_x32;
        read_value[3]   = cfg_r.lat_det;
      end
      REG_CFG_OFFSET:    read_value[OFFSET_W-1:0] = cfg_r.offset;
      REG_CFG_WEIGHT: begin
        read_value[7:0]  = cfg_r.weight_axi;
        read_value[15:8] = cfg_r.weight_stream;
      end
      REG_CFG_DWELL: begin
        read_value[15:0]  = cfg_r.dwell;
        read_value[23:16] = cfg_r.settle;
      end
      REG_CFG_EYE: begin
        read_value[EYE_W-1:0] = cfg_r.min_eye;
        read_value[15:8]      = cfg_r.hyst;
      end
      REG_CFG_REPLAY: begin
        read_value[15:0]  = cfg_r.replay_timer;
        read_value[19:16] = cfg_r.timer_retrain;
      end
      REG_CFG_TRAIN: begin
        read_value[15:0]  = cfg_r.step_timeout;
        read_value[19:16] = cfg_r.attempts;
      end
      REG_CFG_B_AGE:     read_value[7:0] = cfg_r.b_age;
      REG_CFG_SB:        read_value[15:0] = sb_timeout_r;
      REG_STATUS: begin
        read_value[4:0]   = snapshot.state;
        read_value[5]     = snapshot.active;
        read_value[6]     = snapshot.failed;
        read_value[8:7]   = snapshot.rate;
        read_value[9]     = snapshot.offset_small;
        read_value[10]    = i_sb_up;
        read_value[13:12] = snapshot.rx_map.width;
        read_value[15:14] = snapshot.tx_map.width;
      end
      REG_LATENCY:       read_value[MF_W-1:0] = snapshot.latency;
      REG_RX_FAIL0:      read_value = snapshot.rx_map.failed[31:0];
      REG_RX_FAIL1:      read_value = snapshot.rx_map.failed[63:32];
      REG_RX_FAIL2:      read_value[LANES-65:0] = snapshot.rx_map.failed[LANES-1:64];
      REG_TX_FAIL0:      read_value = snapshot.tx_map.failed[31:0];
      REG_TX_FAIL1:      read_value = snapshot.tx_map.failed[63:32];
      REG_TX_FAIL2:      read_value[LANES-65:0] = snapshot.tx_map.failed[LANES-1:64];
      REG_CNT_CRC:       read_value = snapshot.cnt.crc_errors;
      REG_CNT_REPLAY:    read_value = snapshot.cnt.replays;
      REG_CNT_TIMER:     read_value = snapshot.cnt.timer_expiry;
      REG_CNT_LATE:      read_value = snapshot.cnt.late;
      REG_CNT_RETRAIN:   read_value = snapshot.cnt.retrains;
      REG_CNT_SB_RETX:   read_value = i_cnt_sb_retx;
      REG_CNT_DROP:      read_value = snapshot.cnt.stream_drop;
      REG_LINKUP_CYCLES: read_value = snapshot.cnt.linkup_cycles;
      REG_IRQ_STATUS:    read_value[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE:    read_value[IRQ_W-1:0] = irq_enable_r;
      REG_RMT_ADDR:      read_value[APB_ADDR_W-1:0] = rmt_addr_r;
      REG_RMT_WDATA:     read_value = rmt_wdata_r;
      REG_RMT_CTRL:      read_value[RMT_CTRL_WRITE] = rmt_write_r;
      REG_RMT_STATUS: begin
        read_value[RMT_STAT_BUSY]    = rmt_busy;
        read_value[RMT_STAT_DONE]    = rmt_done;
        read_value[RMT_STAT_TIMEOUT] = rmt_timeout;
        read_value[RMT_STAT_ERROR]   = rmt_error;
      end
      REG_RMT_RDATA:     read_value = rmt_rdata;
      default: begin
        if (addr_lane) begin
          read_value = lane_value(snapshot.lane[lane]);
        end else if (addr_m1_lane) begin
          read_value = lane_value(bond_snapshot.lane[m1_lane]);
        end else if (addr_bond) begin
          unique case (access_addr)
            REG_BOND_STATUS: begin
              read_value[1:0] = bond_snapshot.rx_place;
              read_value[3:2] = bond_snapshot.tx_place;
              read_value[5:4] = bond_snapshot.rx_width;
              read_value[7:6] = bond_snapshot.tx_width;
            end
            REG_M1_RX_FAIL0:   read_value = bond_snapshot.rx_map.failed[31:0];
            REG_M1_RX_FAIL1:   read_value = bond_snapshot.rx_map.failed[63:32];
            REG_M1_RX_FAIL2:   read_value[LANES-65:0] = bond_snapshot.rx_map.failed[LANES-1:64];
            REG_M1_TX_FAIL0:   read_value = bond_snapshot.tx_map.failed[31:0];
            REG_M1_TX_FAIL1:   read_value = bond_snapshot.tx_map.failed[63:32];
            REG_M1_TX_FAIL2:   read_value[LANES-65:0] = bond_snapshot.tx_map.failed[LANES-1:64];
            REG_S1_CNT_CRC:    read_value = bond_snapshot.crc_errors;
            REG_S1_CNT_REPLAY: read_value = bond_snapshot.replays;
            REG_S1_CNT_TIMER:  read_value = bond_snapshot.timer_expiry;
            REG_S1_CNT_LATE:   read_value = bond_snapshot.late;
            REG_CNT_HELD:      read_value = bond_snapshot.held0;
            REG_S1_CNT_HELD:   read_value = bond_snapshot.held1;
            default:           ;
          endcase
        end
      end
    endcase
    read_value = read_value | crypt_read_value;
  end

  assign read_data = (addr_mapped && !(access_remote && addr_window)) ? read_value : '0;

  // apb response
  assign o_apb_pready = i_sb_rst_n;
  assign o_apb_prdata = (apb_access && !i_apb_pwrite) ? read_data : '0;
  assign o_apb_pslverr = apb_access && (!addr_mapped || (i_apb_pwrite && !addr_writable));

  // register writes
  always_comb begin
    logic [31:0] value;
    cfg_nxt        = cfg_r;
    sb_timeout_nxt = sb_timeout_r;
    retrain_req    = 1'b0;
    clear_req      = 1'b0;
    irq_enable_nxt = irq_enable_r;
    rmt_addr_nxt   = rmt_addr_r;
    rmt_wdata_nxt  = rmt_wdata_r;
    rmt_write_nxt  = rmt_write_r;
    rmt_start      = 1'b0;
    value          = merge_bytes(read_value, access_wdata, access_strb);
    if (write_en) begin
      unique case (access_addr)
        REG_CTRL: begin
          retrain_req = access_strb[0] && access_wdata[CTRL_RETRAIN];
          clear_req   = access_strb[0] && access_wdata[CTRL_CNT_CLEAR];
        end
        REG_CFG_LINK: begin
          cfg_nxt.rate      = rate_e'(value[1:0]);
          cfg_nxt.force_x32 = value[2];
          cfg_nxt.lat_det   = value[3];
        end
        REG_CFG_OFFSET: cfg_nxt.offset = value[OFFSET_W-1:0];
        REG_CFG_WEIGHT: begin
          cfg_nxt.weight_axi    = value[7:0];
          cfg_nxt.weight_stream = value[15:8];
        end
        REG_CFG_DWELL: begin
          cfg_nxt.dwell  = value[15:0];
          cfg_nxt.settle = value[23:16];
        end
        REG_CFG_EYE: begin
          cfg_nxt.min_eye = value[EYE_W-1:0];
          cfg_nxt.hyst    = value[15:8];
        end
        REG_CFG_REPLAY: begin
          cfg_nxt.replay_timer  = value[15:0];
          cfg_nxt.timer_retrain = value[19:16];
        end
        REG_CFG_TRAIN: begin
          cfg_nxt.step_timeout = value[15:0];
          cfg_nxt.attempts     = value[19:16];
        end
        REG_CFG_B_AGE:  cfg_nxt.b_age = value[7:0];
        REG_CFG_SB:     sb_timeout_nxt = value[15:0];
        REG_IRQ_ENABLE: irq_enable_nxt = value[IRQ_W-1:0];
        REG_RMT_ADDR:   rmt_addr_nxt = value[APB_ADDR_W-1:0];
        REG_RMT_WDATA:  rmt_wdata_nxt = value;
        REG_RMT_CTRL: begin
          rmt_write_nxt = value[RMT_CTRL_WRITE];
          rmt_start     = access_strb[0] && access_wdata[RMT_CTRL_START] && !rmt_busy;
        end
        default:        ;
      endcase
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      cfg_r        <= LINK_CFG_DEFAULT;
      sb_timeout_r <= SB_TIMEOUT_DEFAULT;
      irq_enable_r <= '0;
      rmt_addr_r   <= '0;
      rmt_wdata_r  <= '0;
      rmt_write_r  <= 1'b0;
    end else begin
      cfg_r        <= cfg_nxt;
      sb_timeout_r <= sb_timeout_nxt;
      irq_enable_r <= irq_enable_nxt;
      rmt_addr_r   <= rmt_addr_nxt;
      rmt_wdata_r  <= rmt_wdata_nxt;
      rmt_write_r  <= rmt_write_nxt;
    end
  end

  assign o_sb_timeout = sb_timeout_r;

  // interrupt status, a cause recorded in the cycle of its clear wins
  always_comb begin
    logic [IRQ_W-1:0] set_mask;
    logic [IRQ_W-1:0] clear_mask;
    set_mask = '0;
    if (status_dst_valid) begin
      set_mask = mirror_events;
      set_mask[IRQ_LINK_DOWN] = mirror_events[IRQ_LINK_DOWN]
          || (status_valid_r && status_active_r && !mirror_active);
    end
    set_mask[IRQ_REMOTE_DONE] = rmt_busy && i_rra_rsp_valid;
    clear_mask = '0;
    if (write_en && access_addr == REG_IRQ_STATUS && access_strb[0]) begin
      clear_mask = access_wdata[IRQ_W-1:0];
    end
    irq_status_nxt = (irq_status_r & ~clear_mask) | set_mask;
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r) || crypt_irq;

  // remote access window and incoming remote access
  rd2d_regs_remote u_remote (
      .i_clk          (i_sb_clk),
      .i_rst_n        (i_sb_rst_n),
      .i_start        (rmt_start),
      .i_write        (rmt_write_nxt),
      .i_addr         (rmt_addr_r),
      .i_wdata        (rmt_wdata_r),
      .o_busy         (rmt_busy),
      .o_done         (rmt_done),
      .o_timeout      (rmt_timeout),
      .o_error        (rmt_error),
      .o_rdata        (rmt_rdata),
      .o_rra_valid    (o_rra_valid),
      .o_rra_req      (o_rra_req),
      .i_rra_ready    (i_rra_ready),
      .i_rra_rsp_valid(i_rra_rsp_valid),
      .i_rra_rsp      (i_rra_rsp),
      .i_rri_valid    (i_rri_valid),
      .i_rri_req      (i_rri_req),
      .o_rri_pending  (rri_pending),
      .o_rri_req      (rri_req),
      .i_rri_access   (rri_access),
      .i_read_data    (read_data),
      .o_rri_rsp_valid(o_rri_rsp_valid),
      .o_rri_rdata    (o_rri_rdata)
  );

  // settings mirror to the link domain
  rd2d_regs_cfg #(
      .CRYPTO(CRYPTO)
  ) u_cfg (
      .i_sb_clk        (i_sb_clk),
      .i_sb_rst_n      (i_sb_rst_n),
      .i_cfg           (cfg_r),
      .i_retrain_req   (retrain_req),
      .i_clear_req     (clear_req),
      .i_crypt_cfg     (crypt_cfg),
      .i_crypt_match   (crypt_match),
      .i_switch_req    (switch_req),
      .i_link_clk      (i_link_clk),
      .i_link_rst_n    (i_link_rst_n),
      .o_valid         (cfg_dst_valid),
      .o_cfg           (cfg_dst),
      .o_first         (cfg_dst_first),
      .o_retrain_toggle(cfg_dst_retrain_toggle),
      .o_clear_toggle  (cfg_dst_clear_toggle),
      .o_crypt_cfg     (crypt_cfg_dst),
      .o_crypt_match   (crypt_match_dst),
      .o_switch_toggle (switch_toggle_dst)
  );

  // link domain
  rd2d_regs_link #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_link (
      .i_clk             (i_link_clk),
      .i_rst_n           (i_link_rst_n),
      .i_cfg_valid       (cfg_dst_valid),
      .i_cfg             (cfg_dst),
      .i_cfg_first       (cfg_dst_first),
      .i_retrain_toggle  (cfg_dst_retrain_toggle),
      .i_clear_toggle    (cfg_dst_clear_toggle),
      .o_cfg_pending     (o_cfg_pending),
      .o_cfg_seen        (o_cfg_seen),
      .o_sw_retrain      (o_sw_retrain),
      .i_crypt_cfg       (crypt_cfg_dst),
      .i_crypt_match     (crypt_match_dst),
      .i_switch_toggle   (switch_toggle_dst),
      .i_crypt_status    (i_crypt_status),
      .i_crypt_event     (i_crypt_event),
      .o_crypt_cfg       (o_crypt_cfg),
      .o_crypt_match     (o_crypt_match),
      .o_crypt_switch_req(o_crypt_switch_req),
      .i_state           (i_state),
      .i_active          (i_active),
      .i_failed          (i_failed),
      .i_rate            (i_rate),
      .i_tx_map          (i_tx_map),
      .i_rx_map          (i_rx_map),
      .i_tx_place        (i_tx_place),
      .i_rx_place        (i_rx_place),
      .i_latency         (i_latency),
      .i_offset_small    (i_offset_small),
      .i_lane_stat       (i_lane_stat),
      .i_ev_crc          (i_ev_crc),
      .i_ev_replay       (i_ev_replay),
      .i_ev_timer        (i_ev_timer),
      .i_ev_late         (i_ev_late),
      .i_ev_held         (i_ev_held),
      .i_ev_retrain      (i_ev_retrain),
      .i_linkup_cycles   (i_linkup_cycles),
      .i_cnt_stream_drop (i_cnt_stream_drop),
      .o_status_valid    (status_offer),
      .i_status_ready    (status_src_ready),
      .o_status          (link_status),
      .o_bond            (link_bond),
      .o_events          (link_events),
      .o_crypt           (link_crypt),
      .o_cnt_integrity   (link_cnt_integrity),
      .o_crypt_events    (link_crypt_events)
  );

  // status mirror to the sideband domain
  rd2d_regs_status #(
      .MODULES(MODULES),
      .CRYPTO (CRYPTO)
  ) u_status (
      .i_link_clk              (i_link_clk),
      .i_link_rst_n            (i_link_rst_n),
      .i_valid                 (status_offer),
      .o_ready                 (status_src_ready),
      .i_status                (link_status),
      .i_bond                  (link_bond),
      .i_events                (link_events),
      .i_crypt                 (link_crypt),
      .i_cnt_integrity         (link_cnt_integrity),
      .i_crypt_events          (link_crypt_events),
      .i_sb_clk                (i_sb_clk),
      .i_sb_rst_n              (i_sb_rst_n),
      .o_valid                 (status_dst_valid),
      .o_events                (mirror_events),
      .o_active                (mirror_active),
      .o_snapshot              (snapshot),
      .o_bond_snapshot         (bond_snapshot),
      .o_crypt_events          (mirror_crypt_events),
      .o_crypt_snapshot        (crypt_snapshot),
      .o_cnt_integrity_snapshot(cnt_integrity_snapshot)
  );

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      status_valid_r  <= 1'b0;
      status_active_r <= 1'b0;
    end else if (status_dst_valid) begin
      status_valid_r  <= 1'b1;
      status_active_r <= mirror_active;
    end
  end

  // crypto registers, key sets and causes 16 to 19
  if (CRYPT) begin : g_crypt
    rd2d_regs_crypt u_crypt (
        .i_sb_clk       (i_sb_clk),
        .i_sb_rst_n     (i_sb_rst_n),
        .i_addr         (access_addr),
        .i_write_en     (write_en),
        .i_wdata        (access_wdata),
        .i_strb         (access_strb),
        .o_mapped       (addr_crypt),
        .o_writable     (addr_crypt_writable),
        .o_key_window   (addr_key),
        .o_read_value   (crypt_read_value),
        .o_cfg          (crypt_cfg),
        .o_match        (crypt_match),
        .o_switch_req   (switch_req),
        .i_mirror_valid (status_dst_valid),
        .i_mirror_events(mirror_crypt_events),
        .i_status       (crypt_snapshot),
        .i_cnt_integrity(cnt_integrity_snapshot),
        .o_irq          (crypt_irq),
        .i_link_clk     (i_link_clk),
        .i_link_rst_n   (i_link_rst_n),
        .o_key_wr_valid (o_key_wr_valid),
        .i_key_wr_ready (i_key_wr_ready),
        .o_key_wr_side  (o_key_wr_side),
        .o_key_wr_stream(o_key_wr_stream),
        .o_key_wr_set   (o_key_wr_set),
        .o_key_wr_key   (o_key_wr_key),
        .o_key_wr_fixed (o_key_wr_fixed)
    );
  end else begin : g_plain
    assign addr_crypt          = 1'b0;
    assign addr_crypt_writable = 1'b0;
    assign addr_key            = 1'b0;
    assign crypt_read_value    = '0;
    assign crypt_cfg           = CRYPT_CFG_DEFAULT;
    assign crypt_match         = CRYPT_MATCH_DEFAULT;
    assign switch_req          = '0;
    assign crypt_irq           = 1'b0;
    assign o_key_wr_valid      = 1'b0;
    assign o_key_wr_side       = 1'b0;
    assign o_key_wr_stream     = '0;
    assign o_key_wr_set        = 1'b0;
    assign o_key_wr_key        = '0;
    assign o_key_wr_fixed      = '0;
  end

  // assertions
`ifndef SYNTHESIS
  property p_apb_no_error_on_mapped_read;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) apb_access && !i_apb_pwrite && addr_mapped
        |-> !o_apb_pslverr;
  endproperty
  a_apb_no_error_on_mapped_read :
  assert property (p_apb_no_error_on_mapped_read);
`endif

endmodule
