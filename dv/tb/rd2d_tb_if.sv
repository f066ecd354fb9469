interface rd2d_axi_if (
    input logic clk
);
  import rd2d_pkg::*;

  logic rst_n;

  logic awvalid;
  logic awready;
  ax_req_t aw;

  logic wvalid;
  logic wready;
  w_beat_t w;

  logic bvalid;
  logic bready;
  b_rsp_t b;

  logic arvalid;
  logic arready;
  ax_req_t ar;

  logic rvalid;
  logic rready;
  r_beat_t r;
endinterface

interface rd2d_axis_if (
    input logic clk
);
  import rd2d_pkg::*;

  logic rst_n;
  logic tvalid;
  logic tready;
  s_beat_t t;
endinterface

interface rd2d_apb_if (
    input logic clk
);
  import rd2d_pkg::*;

  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
endinterface

interface rd2d_phy_if;
  import rd2d_pkg::*;

  logic tx_clk;
  logic rx_clk;

  logic [LANES-1:0][WORD_W-1:0] tx_data;
  logic [WORD_W-1:0] tx_track;

  logic [LANES-1:0][WORD_W-1:0] rx_data;
  logic [WORD_W-1:0] rx_track;
  logic [WORD_W-1:0] rx_edge;
  logic [LANES-1:0][DCODE_W-1:0] dcode;
  logic [CCODE_W-1:0] ccode;

  logic [1:0] rate;
  logic cal_req;
  logic cal_done;
  logic ready;
endinterface
