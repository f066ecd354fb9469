module rd2d_regs_crypt
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
(
    input  logic                                        i_sb_clk,
    input  logic                                        i_sb_rst_n,
    input  logic          [             APB_ADDR_W-1:0] i_addr,
    input  logic                                        i_write_en,
    input  logic          [                       31:0] i_wdata,
    input  logic          [                        3:0] i_strb,
    output logic                                        o_mapped,
    output logic                                        o_writable,
    output logic                                        o_key_window,
    output logic          [                       31:0] o_read_value,
    output crypt_cfg_t                                  o_cfg,
    output crypt_match_t                                o_match,
    output stream_mask_t                                o_switch_req,
    input  logic                                        i_mirror_valid,
    input  logic          [IRQ_CRYPT_W-1:IRQ_INTEGRITY] i_mirror_events,
    input  crypt_status_t                               i_status,
    input  logic          [                       31:0] i_cnt_integrity,
    output logic                                        o_irq,
    input  logic                                        i_link_clk,
    input  logic                                        i_link_rst_n,
    output logic                                        o_key_wr_valid,
    input  logic                                        i_key_wr_ready,
    output logic                                        o_key_wr_side,
    output stream_t                                     o_key_wr_stream,
    output logic                                        o_key_wr_set,
    output key_t                                        o_key_wr_key,
    output fixed_t                                      o_key_wr_fixed
);

  // key window layout: side, stream, set and word from the address
  localparam int unsigned KEY_WORD_LSB = 2;
  localparam int unsigned KEY_SET_LSB = 6;
  localparam int unsigned KEY_STREAM_LSB = 7;
  localparam int unsigned KEY_SIDE_LSB = 9;
  localparam logic [3:0] KEY_LAST_WORD = 4'd8;

  // register field positions
  localparam int unsigned CFG_EPOCH_LSB = 8;
  localparam int unsigned STATUS_BYPASS = 4;
  localparam int unsigned STATUS_SET_HELD = 5;
  localparam int unsigned STATUS_TX_SET_LSB = 8;
  localparam int unsigned STATUS_RX_SET_LSB = 12;
  localparam int unsigned STATUS_SWITCH_PENDING_LSB = 16;
  localparam int unsigned STATUS_CTR_MAX_LSB = 20;
  localparam int unsigned STATUS_INTEGRITY_LSB = 24;

  typedef logic [IRQ_CRYPT_W-1:IRQ_INTEGRITY] causes_t;

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  crypt_cfg_t cfg_r;
  crypt_cfg_t cfg_nxt;
  crypt_match_t match_r;
  crypt_match_t match_nxt;
  causes_t irq_status_r;
  causes_t irq_status_nxt;
  causes_t irq_enable_r;
  causes_t irq_enable_nxt;
  logic key_word;
  logic [3:0] key_word_index;

  // address decode
  assign key_word_index = i_addr[KEY_WORD_LSB+:4];
  assign key_word = i_addr >= REG_CRYPT_KEY_BASE && i_addr <= REG_CRYPT_KEY_LAST
      && i_addr[1:0] == 2'b00 && key_word_index <= KEY_LAST_WORD;

  always_comb begin
    o_mapped   = 1'b1;
    o_writable = 1'b0;
    unique case (i_addr)
      REG_CRYPT_CFG, REG_CRYPT_MATCH, REG_CRYPT_CTRL: o_writable = 1'b1;
      REG_CRYPT_STATUS, REG_CRYPT_KEYVALID, REG_CNT_INTEGRITY, REG_CNT_EPOCH: o_writable = 1'b0;
      default: begin
        o_mapped   = key_word;
        o_writable = key_word;
      end
    endcase
  end

  assign o_key_window = key_word;

  // read mux, with causes 16 to 19 of the interrupt registers
  always_comb begin
    o_read_value = '0;
    unique case (i_addr)
      REG_CRYPT_CFG: begin
        o_read_value[CRYPT_STREAMS-1:0]          = cfg_r.secure;
        o_read_value[CFG_EPOCH_LSB+:EPOCH_LEN_W] = cfg_r.epoch;
      end
      REG_CRYPT_MATCH:    o_read_value = match_r;
      REG_CRYPT_STATUS: begin
        o_read_value[CRYPT_STREAMS-1:0]                        = i_status.secure;
        o_read_value[STATUS_BYPASS]                            = i_status.bypass;
        o_read_value[STATUS_SET_HELD]                          = i_status.set_held;
        o_read_value[STATUS_TX_SET_LSB+:CRYPT_STREAMS]         = i_status.tx_set;
        o_read_value[STATUS_RX_SET_LSB+:CRYPT_STREAMS]         = i_status.rx_set;
        o_read_value[STATUS_SWITCH_PENDING_LSB+:CRYPT_STREAMS] = i_status.switch_pending;
        o_read_value[STATUS_CTR_MAX_LSB+:CRYPT_STREAMS]        = i_status.ctr_max;
        o_read_value[STATUS_INTEGRITY_LSB+:CRYPT_STREAMS]      = i_status.integrity;
      end
      REG_CRYPT_KEYVALID: o_read_value[$bits(i_status.key_valid)-1:0] = i_status.key_valid;
      REG_CNT_INTEGRITY:  o_read_value = i_cnt_integrity;
      REG_CNT_EPOCH:      o_read_value = i_status.cnt_epoch;
      REG_IRQ_STATUS:     o_read_value[IRQ_CRYPT_W-1:IRQ_INTEGRITY] = irq_status_r;
      REG_IRQ_ENABLE:     o_read_value[IRQ_CRYPT_W-1:IRQ_INTEGRITY] = irq_enable_r;
      default:            ;
    endcase
  end

  // register writes
  always_comb begin
    logic [31:0] value;
    cfg_nxt        = cfg_r;
    match_nxt      = match_r;
    irq_enable_nxt = irq_enable_r;
    o_switch_req   = '0;
    value          = merge_bytes(o_read_value, i_wdata, i_strb);
    if (i_write_en) begin
      unique case (i_addr)
        REG_CRYPT_CFG: begin
          cfg_nxt.secure = value[CRYPT_STREAMS-1:0];
          cfg_nxt.epoch  = value[CFG_EPOCH_LSB+:EPOCH_LEN_W];
        end
        REG_CRYPT_MATCH: match_nxt = value;
        REG_CRYPT_CTRL: o_switch_req = i_strb[0] ? i_wdata[CRYPT_STREAMS-1:0] : '0;
        REG_IRQ_ENABLE: irq_enable_nxt = value[IRQ_CRYPT_W-1:IRQ_INTEGRITY];
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_sb_clk) begin
    if (!i_sb_rst_n) begin
      cfg_r        <= CRYPT_CFG_DEFAULT;
      match_r      <= CRYPT_MATCH_DEFAULT;
      irq_enable_r <= '0;
    end else begin
      cfg_r        <= cfg_nxt;
      match_r      <= match_nxt;
      irq_enable_r <= irq_enable_nxt;
    end
  end

  assign o_cfg   = cfg_r;
  assign o_match = match_r;

  // interrupt causes, a cause recorded in the cycle of its clear wins
  always_comb begin
    causes_t set_mask;
    causes_t clear_mask;
    set_mask   = i_mirror_valid ? i_mirror_events : '0;
    clear_mask = '0;
    if (i_write_en && i_addr == REG_IRQ_STATUS && i_strb[IRQ_INTEGRITY/8]) begin
      clear_mask = i_wdata[IRQ_CRYPT_W-1:IRQ_INTEGRITY];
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

  // key sets
  rd2d_regs_key u_key (
      .i_sb_clk       (i_sb_clk),
      .i_sb_rst_n     (i_sb_rst_n),
      .i_write        (i_write_en && key_word),
      .i_side         (i_addr[KEY_SIDE_LSB]),
      .i_stream       (i_addr[KEY_STREAM_LSB+:CRYPT_STREAM_W]),
      .i_set          (i_addr[KEY_SET_LSB]),
      .i_word         (key_word_index),
      .i_wdata        (i_wdata),
      .i_strb         (i_strb),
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

endmodule
