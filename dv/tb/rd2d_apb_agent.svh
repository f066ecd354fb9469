typedef enum int {
  RI_ID,
  RI_CTRL,
  RI_CFG_LINK,
  RI_CFG_OFFSET,
  RI_CFG_WEIGHT,
  RI_CFG_DWELL,
  RI_CFG_EYE,
  RI_CFG_REPLAY,
  RI_CFG_TRAIN,
  RI_CFG_B_AGE,
  RI_CFG_SB,
  RI_STATUS,
  RI_LATENCY,
  RI_RX_FAIL0,
  RI_TX_FAIL0,
  RI_CNT_CRC,
  RI_CNT_REPLAY,
  RI_CNT_TIMER,
  RI_CNT_LATE,
  RI_CNT_RETRAIN,
  RI_CNT_SB_RETX,
  RI_CNT_DROP,
  RI_LINKUP_CYCLES,
  RI_IRQ_STATUS,
  RI_IRQ_ENABLE,
  RI_LANE_BASE,
  RI_RMT_ADDR,
  RI_RMT_WDATA,
  RI_RMT_CTRL,
  RI_RMT_STATUS,
  RI_RMT_RDATA,
  RI_COUNT
} reg_index_e;

typedef enum int {
  RF_STATUS_STATE,
  RF_STATUS_ACTIVE,
  RF_STATUS_RATE,
  RF_STATUS_RX_WIDTH,
  RF_STATUS_TX_WIDTH,
  RF_LANE_CODE,
  RF_LANE_WINDOW,
  RF_LANE_FAIL_SWEEP,
  RF_LANE_FAIL_CORR,
  RF_CTRL_RETRAIN,
  RF_CFG_LINK_RATE,
  RF_CFG_LINK_FORCE_X32,
  RF_STATUS_SB_UP,
  RF_RMT_CTRL_START,
  RF_RMT_CTRL_WRITE,
  RF_RMT_STATUS_BUSY,
  RF_RMT_STATUS_DONE,
  RF_RMT_STATUS_TIMEOUT,
  RF_RMT_STATUS_ERROR,
  RF_CFG_EYE_HYST,
  RF_COUNT
} reg_field_e;

// addresses and field positions come from the software register header
class rd2d_reg_map;
  static logic [APB_ADDR_W-1:0] addr[RI_COUNT];
  static int field[RF_COUNT];

  static function void load();
    for (int i = 0; i < RI_COUNT; i++) addr[i] = APB_ADDR_W'(rd2d_reg_addr(i));
    for (int i = 0; i < RF_COUNT; i++) field[i] = rd2d_reg_field(i);
  endfunction
endclass

class rd2d_apb_agent;
  string name;
  virtual rd2d_apb_if vif;
  bit busy = 1'b0;
  int errors = 0;

  function new(string name, virtual rd2d_apb_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  task access (bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit slverr);
    int wait_cycles = 0;
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    while (vif.rst_n !== 1'b1) @(posedge vif.clk);
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? 4'hF : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      wait_cycles++;
      if (wait_cycles == 64)
        $fatal(
            1,
            "%s: APB %s of %03h expected PREADY high (zero wait states), seen %b for 64 cycles",
            name,
            write ? "write" : "read",
            addr,
            vif.pready
        );
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr === 1'b1;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    busy = 1'b0;
  endtask

  task write(reg_index_e index, logic [31:0] data, int offset = 0);
    logic [31:0] unused;
    bit slverr;
    access (1'b1, rd2d_reg_map::addr[index] + APB_ADDR_W'(offset), data, unused, slverr);
    if (slverr) begin
      errors++;
      $error("%s: write of %s expected OKAY, seen PSLVERR", name, index.name());
    end
  endtask

  task read(reg_index_e index, output logic [31:0] data, input int offset = 0);
    bit slverr;
    access (1'b0, rd2d_reg_map::addr[index] + APB_ADDR_W'(offset), '0, data, slverr);
    if (slverr) begin
      errors++;
      $error("%s: read of %s + %0h expected OKAY, seen PSLVERR", name, index.name(), offset);
    end
  endtask
endclass
