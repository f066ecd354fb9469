module rd2d_ram_2c #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_wr_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef RD2D_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_wr_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_rd_clk) begin
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end else begin : g_macro
    // macro choice by depth, deeper arrays tiled by rows
    // Arrays deeper than 64 entries are built from 64x64 rows. The 128x64 register
    // file is not used, because its power straps sit too close to its pin edge for
    // the router to reach the pins without spacing violations.
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] rdata_row;

    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    assign wdata_pad   = PAD_W'(i_wdata);

    if (ROWS > 1) begin : g_rows
      assign wr_row = ROW_W'(i_waddr >> MACRO_ADDR_W);
      assign rd_row = ROW_W'(i_raddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic wen;
        logic ren;
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wen = i_we && (wr_row == ROW_W'(row));
        assign ren = i_re && (rd_row == ROW_W'(row));
        assign wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_wr_clk),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_rd_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rdata)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_wr_clk),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_rd_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rdata)
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_rd_clk) begin
        if (i_re) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rdata = rdata_row[rd_row_r][WIDTH-1:0];
    end else begin : g_no_mux
      assign o_rdata = rdata_row[0][WIDTH-1:0];
    end
  end

  // assertions
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "rd2d_ram_2c needs at least two entries");
  end
`endif

endmodule
