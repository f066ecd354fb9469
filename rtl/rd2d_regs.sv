module rd2d_regs
  import rd2d_pkg::*;
#(
    parameter int unsigned MODULES = 1
) (
    input  logic                                     i_sb_clk,
    input  logic                                     i_sb_rst_n,
    input  logic                                     i_link_clk,
    input  logic                                     i_link_rst_n,
    input  logic                                     i_apb_psel,
    input  logic                                     i_apb_penable,
    input  logic                                     i_apb_pwrite,
    input  logic         [APB_ADDR_W-1:0]            i_apb_paddr,
    input  logic         [          31:0]            i_apb_pwdata,
    input  logic         [           3:0]            i_apb_pstrb,
    // every register is open to every master, so the protection type is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [           2:0]            i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [          31:0]            o_apb_prdata,
    output logic                                     o_apb_pready,
    output logic                                     o_apb_pslverr,
    output logic                                     o_irq,
    output logic         [          15:0]            o_sb_timeout,
    input  logic                                     i_sb_up,
    input  logic         [          31:0]            i_cnt_sb_retx,
    output logic                                     o_rra_valid,
    output rra_req_t                                 o_rra_req,
    input  logic                                     i_rra_ready,
    input  logic                                     i_rra_rsp_valid,
    input  rra_rsp_t                                 i_rra_rsp,
    input  logic                                     i_rri_valid,
    input  rra_req_t                                 i_rri_req,
    output logic                                     o_rri_rsp_valid,
    output logic         [          31:0]            o_rri_rdata,
    output link_cfg_t                                o_cfg_pending,
    output logic                                     o_cfg_seen,
    output logic                                     o_sw_retrain,
    input  train_state_e                             i_state,
    input  logic                                     i_active,
    input  logic                                     i_failed,
    input  rate_e                                    i_rate,
    input  lane_map_t    [   MODULES-1:0]            i_tx_map,
    input  lane_map_t    [   MODULES-1:0]            i_rx_map,
    input  place_e                                   i_tx_place,
    input  place_e                                   i_rx_place,
    input  logic         [      MF_W-1:0]            i_latency,
    input  logic                                     i_offset_small,
    input  lane_stat_t   [   MODULES-1:0][LANES-1:0] i_lane_stat,
    input  logic         [   MODULES-1:0]            i_ev_crc,
    input  logic         [   MODULES-1:0]            i_ev_replay,
    input  logic         [   MODULES-1:0]            i_ev_timer,
    input  logic         [   MODULES-1:0]            i_ev_late,
    input  logic         [   MODULES-1:0][HELD_W-1:0] i_ev_held,
    input  logic                                     i_ev_retrain,
    input  logic         [          31:0]            i_linkup_cycles,
    input  logic         [          31:0]            i_cnt_stream_drop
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

  typedef struct packed {
    logic first;
    logic clear_toggle;
    logic retrain_toggle;
    link_cfg_t cfg;
  } cfg_xfer_t;

  typedef struct packed {
    logic [IRQ_W-1:0] events;
    link_status_t status;
  } status_xfer_t;

  localparam int unsigned CFG_XFER_W = $bits(cfg_xfer_t);
  localparam int unsigned STATUS_XFER_W = $bits(status_xfer_t);
  localparam int unsigned MIRROR_W = STATUS_XFER_W + (BONDED ? $bits(bond_status_t) : 0);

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
  logic retrain_pending_r;
  logic retrain_toggle_r;
  logic clear_req;
  logic clear_pending_r;
  logic clear_toggle_r;
  logic cfg_first_r;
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
  logic rmt_busy_r;
  logic rmt_done_r;
  logic rmt_timeout_r;
  logic rmt_error_r;
  logic [31:0] rmt_rdata_r;
  logic rra_valid_r;
  rra_req_t rra_req_r;
  logic rmt_start;
  logic rri_pending_r;
  rra_req_t rri_req_r;
  logic rri_rsp_valid_r;
  logic [31:0] rri_rdata_r;
  logic status_valid_r;
  logic status_active_r;
  logic snapshot_valid_r;
  logic link_run_sync;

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
  logic [31:0] read_value;
  logic [31:0] read_data;
  logic write_en;

  // crossings
  cfg_xfer_t cfg_src;
  logic cfg_src_ready;
  logic cfg_dst_valid;
  cfg_xfer_t cfg_dst;
  link_status_t link_status;
  // the x64 build leaves the bonded copies unread
  /* verilator lint_off UNUSEDSIGNAL */
  bond_status_t link_bond;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IRQ_W-1:0] link_events;
  status_xfer_t status_src;
  logic [MIRROR_W-1:0] mirror_src;
  logic status_offer;
  logic status_src_ready;
  logic status_dst_valid;
  logic [MIRROR_W-1:0] mirror_dst;
  status_xfer_t status_dst;
  bond_status_t bond_dst;
  link_status_t snapshot;
  bond_status_t bond_snapshot;

  // access select
  assign apb_access = i_apb_psel && i_apb_penable;
  assign rri_access = rri_pending_r && !apb_access;
  assign access_remote = !apb_access;
  assign access_valid = apb_access || rri_access;
  assign access_write = apb_access ? i_apb_pwrite : rri_req_r.write;
  assign access_addr = apb_access ? i_apb_paddr : rri_req_r.addr;
  assign access_wdata = apb_access ? i_apb_pwdata : rri_req_r.wdata;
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
        addr_mapped = addr_lane || addr_m1_lane || addr_bond;
      end
    endcase
  end

  // the window is not reachable from the partner, so a remote access cannot start another
  assign write_en = access_valid && access_write && addr_mapped && addr_writable
      && !(access_remote && addr_window);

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
        read_value[RMT_STAT_BUSY]    = rmt_busy_r;
        read_value[RMT_STAT_DONE]    = rmt_done_r;
        read_value[RMT_STAT_TIMEOUT] = rmt_timeout_r;
        read_value[RMT_STAT_ERROR]   = rmt_error_r;
      end
      REG_RMT_RDATA:     read_value = rmt_rdata_r;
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
          rmt_start     = access_strb[0] && access_wdata[RMT_CTRL_START] && !rmt_busy_r;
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
      set_mask = status_dst.events;
      set_mask[IRQ_LINK_DOWN] = status_dst.events[IRQ_LINK_DOWN]
          || (status_valid_r && status_active_r && !status_dst.status.active);
    end
    set_mask[IRQ_REMOTE_DONE] = rmt_busy_r && i_rra_rsp_valid;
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

  assign o_irq = |(irq_status_r & irq_enable_r);

  // remote access window
  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      rmt_busy_r    <= 1'b0;
      rmt_done_r    <= 1'b0;
      rmt_timeout_r <= 1'b0;
      rmt_error_r   <= 1'b0;
      rra_valid_r   <= 1'b0;
    end else if (rmt_start) begin
      rmt_busy_r    <= 1'b1;
      rmt_done_r    <= 1'b0;
      rmt_timeout_r <= 1'b0;
      rmt_error_r   <= 1'b0;
      rra_valid_r   <= 1'b1;
    end else begin
      if (rra_valid_r && i_rra_ready) begin
        rra_valid_r <= 1'b0;
      end
      if (rmt_busy_r && i_rra_rsp_valid) begin
        rmt_busy_r    <= 1'b0;
        rmt_done_r    <= !i_rra_rsp.timeout && !i_rra_rsp.error;
        rmt_timeout_r <= i_rra_rsp.timeout;
        rmt_error_r   <= i_rra_rsp.error && !i_rra_rsp.timeout;
        rra_valid_r   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      rmt_rdata_r <= '0;
    end else if (rmt_busy_r && i_rra_rsp_valid && !rra_req_r.write && !i_rra_rsp.timeout
                 && !i_rra_rsp.error) begin
      rmt_rdata_r <= i_rra_rsp.rdata;
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      rra_req_r <= '0;
    end else if (rmt_start) begin
      rra_req_r.write <= rmt_write_nxt;
      rra_req_r.addr  <= rmt_addr_r;
      rra_req_r.wdata <= rmt_wdata_r;
    end
  end

  assign o_rra_valid = rra_valid_r;
  assign o_rra_req   = rra_req_r;

  // incoming remote access, served in a cycle without an apb access phase
  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      rri_pending_r   <= 1'b0;
      rri_rsp_valid_r <= 1'b0;
    end else begin
      rri_rsp_valid_r <= rri_access;
      if (i_rri_valid) begin
        rri_pending_r <= 1'b1;
      end else if (rri_access) begin
        rri_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      rri_req_r   <= '0;
      rri_rdata_r <= '0;
    end else begin
      if (i_rri_valid) begin
        rri_req_r <= i_rri_req;
      end
      if (rri_access) begin
        rri_rdata_r <= rri_req_r.write ? '0 : read_data;
      end
    end
  end

  assign o_rri_rsp_valid = rri_rsp_valid_r;
  assign o_rri_rdata = rri_rdata_r;

  // settings mirror to the link domain
  assign cfg_src = '{
          first: cfg_first_r,
          clear_toggle: clear_toggle_r ^ clear_pending_r,
          retrain_toggle: retrain_toggle_r ^ retrain_pending_r,
          cfg: cfg_r
      };

  // a request toggles the mirror once when launched, so requests between launches merge
  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      cfg_first_r       <= 1'b1;
      retrain_pending_r <= 1'b0;
      retrain_toggle_r  <= 1'b0;
      clear_pending_r   <= 1'b0;
      clear_toggle_r    <= 1'b0;
    end else if (cfg_src_ready) begin
      cfg_first_r       <= 1'b0;
      retrain_pending_r <= retrain_req;
      retrain_toggle_r  <= retrain_toggle_r ^ retrain_pending_r;
      clear_pending_r   <= clear_req;
      clear_toggle_r    <= clear_toggle_r ^ clear_pending_r;
    end else begin
      retrain_pending_r <= retrain_pending_r || retrain_req;
      clear_pending_r   <= clear_pending_r || clear_req;
    end
  end

  // The settings word is offered only out of reset. A reset cuts the request short while the far
  // side may still see it high, and the word must hold still until that side has taken it.
  rd2d_cdc_bundle #(
      .WIDTH(CFG_XFER_W)
  ) u_cfg_cdc (
      .i_src_clk  (i_sb_clk),
      .i_src_rst_n(i_sb_rst_n),
      .i_src_valid(i_sb_rst_n),
      .o_src_ready(cfg_src_ready),
      .i_src_data (cfg_src),
      .i_dst_clk  (i_link_clk),
      .i_dst_rst_n(i_link_rst_n),
      .o_dst_valid(cfg_dst_valid),
      .o_dst_data (cfg_dst)
  );

  // link domain
  rd2d_regs_link #(
      .MODULES(MODULES)
  ) u_link (
      .i_clk            (i_link_clk),
      .i_rst_n          (i_link_rst_n),
      .i_cfg_valid      (cfg_dst_valid),
      .i_cfg            (cfg_dst.cfg),
      .i_cfg_first      (cfg_dst.first),
      .i_retrain_toggle (cfg_dst.retrain_toggle),
      .i_clear_toggle   (cfg_dst.clear_toggle),
      .o_cfg_pending    (o_cfg_pending),
      .o_cfg_seen       (o_cfg_seen),
      .o_sw_retrain     (o_sw_retrain),
      .i_state          (i_state),
      .i_active         (i_active),
      .i_failed         (i_failed),
      .i_rate           (i_rate),
      .i_tx_map         (i_tx_map),
      .i_rx_map         (i_rx_map),
      .i_tx_place       (i_tx_place),
      .i_rx_place       (i_rx_place),
      .i_latency        (i_latency),
      .i_offset_small   (i_offset_small),
      .i_lane_stat      (i_lane_stat),
      .i_ev_crc         (i_ev_crc),
      .i_ev_replay      (i_ev_replay),
      .i_ev_timer       (i_ev_timer),
      .i_ev_late        (i_ev_late),
      .i_ev_held        (i_ev_held),
      .i_ev_retrain     (i_ev_retrain),
      .i_linkup_cycles  (i_linkup_cycles),
      .i_cnt_stream_drop(i_cnt_stream_drop),
      .o_status_valid   (status_offer),
      .i_status_ready   (status_src_ready),
      .o_status         (link_status),
      .o_bond           (link_bond),
      .o_events         (link_events)
  );

  assign status_src = '{events: link_events, status: link_status};

  // The bonded copies ride in the same mirror word, so every register of one read comes from
  // one link-domain sample.
  if (BONDED) begin : g_bond_mirror
    assign mirror_src = {link_bond, status_src};
    assign bond_dst   = mirror_dst[MIRROR_W-1:STATUS_XFER_W];
  end else begin : g_single_mirror
    assign mirror_src = status_src;
    assign bond_dst   = '0;
  end

  assign status_dst = mirror_dst[STATUS_XFER_W-1:0];

  // status mirror to the sideband domain
  rd2d_cdc_bundle #(
      .WIDTH(MIRROR_W)
  ) u_status_cdc (
      .i_src_clk  (i_link_clk),
      .i_src_rst_n(i_link_rst_n),
      .i_src_valid(status_offer),
      .o_src_ready(status_src_ready),
      .i_src_data (mirror_src),
      .i_dst_clk  (i_sb_clk),
      .i_dst_rst_n(i_sb_rst_n),
      .o_dst_valid(status_dst_valid),
      .o_dst_data (mirror_dst)
  );

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      status_valid_r  <= 1'b0;
      status_active_r <= 1'b0;
    end else if (status_dst_valid) begin
      status_valid_r  <= 1'b1;
      status_active_r <= status_dst.status.active;
    end
  end

  // Reads show zero while the link domain is in reset and until a mirror launched after it lands.
  // A mirror caught in the crossing by the reset is dropped, because its counters are stale.
  rd2d_sync #(
      .WIDTH(1)
  ) u_link_run_sync (
      .i_clk  (i_sb_clk),
      .i_rst_n(i_sb_rst_n),
      .i_d    (i_link_rst_n),
      .o_q    (link_run_sync)
  );

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n || !link_run_sync) begin
      snapshot_valid_r <= 1'b0;
    end else if (status_dst_valid) begin
      snapshot_valid_r <= 1'b1;
    end
  end

  assign snapshot = snapshot_valid_r ? status_dst.status : '0;
  assign bond_snapshot = snapshot_valid_r ? bond_dst : '0;

  // assertions
`ifndef SYNTHESIS
  property p_rra_stable;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) o_rra_valid && !i_rra_ready |=> o_rra_valid
        && $stable(
        o_rra_req
    );
  endproperty
  a_rra_stable :
  assert property (p_rra_stable);

  property p_rra_rsp_when_busy;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) i_rra_rsp_valid |-> rmt_busy_r;
  endproperty
  a_rra_rsp_when_busy :
  assert property (p_rra_rsp_when_busy);

  property p_rri_one_at_a_time;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) i_rri_valid |-> !rri_pending_r;
  endproperty
  a_rri_one_at_a_time :
  assert property (p_rri_one_at_a_time);

  property p_rri_served;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) rri_pending_r |-> ##[0:1] rri_access;
  endproperty
  a_rri_served :
  assert property (p_rri_served);

  property p_apb_no_error_on_mapped_read;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) apb_access && !i_apb_pwrite && addr_mapped
        |-> !o_apb_pslverr;
  endproperty
  a_apb_no_error_on_mapped_read :
  assert property (p_apb_no_error_on_mapped_read);

  property p_snapshot_cleared_in_link_reset;
    @(posedge i_sb_clk) disable iff (!i_sb_rst_n) !link_run_sync |=> !snapshot_valid_r;
  endproperty
  a_snapshot_cleared_in_link_reset :
  assert property (p_snapshot_cleared_in_link_reset);
`endif

endmodule
