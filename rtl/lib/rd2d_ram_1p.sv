module rd2d_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

`ifdef RD2D_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO && DEPTH <= MACRO_DEPTH) begin : g_macro
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [MACRO_COLS*MACRO_WIDTH-1:0] wdata_wide;
    /* verilator lint_off UNUSEDSIGNAL */
    // the last column is only partly used
    logic [MACRO_COLS*MACRO_WIDTH-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_wide = {{(MACRO_COLS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign o_rdata = rdata_wide[WIDTH-1:0];

    for (genvar col = 0; col < MACRO_COLS; col++) begin : g_col
      fakeram7_64x256 u_ram (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end else if (USE_MACRO) begin : g_no_macro
    $error("rd2d_ram_1p: no macro for %0d x %0d", DEPTH, WIDTH);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("rd2d_ram_1p: address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
