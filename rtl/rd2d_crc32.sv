module rd2d_crc32 #(
    parameter int unsigned DATA_W = rd2d_pkg::CRC_COVER_W
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic [DATA_W-1:0] i_data,
    output logic [      31:0] o_crc
);

  localparam int unsigned CRC_BITS = 32;
  localparam logic [CRC_BITS-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  // first stage folds each group of input bits, second stage folds the groups
  localparam int unsigned GROUPS = 32;
  localparam int unsigned GROUP_W = (DATA_W + GROUPS - 1) / GROUPS;

  typedef logic [DATA_W-1:0][CRC_BITS-1:0] column_table_t;

  // Column k is the change of the final crc when input bit k is set. Bit k is
  // shifted in k-th, so it still passes through DATA_W-1-k register steps.
  function automatic column_table_t crc_columns();
    column_table_t columns;
    logic [CRC_BITS-1:0] column;
    column = POLY_REFLECTED;
    for (int k = DATA_W - 1; k >= 0; k--) begin
      columns[k] = column;
      column = (column >> 1) ^ (column[0] ? POLY_REFLECTED : '0);
    end
    return columns;
  endfunction

  // crc of an all-zero message, start value and final inversion included
  function automatic logic [CRC_BITS-1:0] crc_offset();
    logic [CRC_BITS-1:0] state;
    state = '1;
    for (int k = 0; k < DATA_W; k++) begin
      state = (state >> 1) ^ (state[0] ? POLY_REFLECTED : '0);
    end
    return ~state;
  endfunction

  localparam column_table_t COLUMNS = crc_columns();
  localparam logic [CRC_BITS-1:0] OFFSET = crc_offset();

  logic [  GROUPS-1:0][CRC_BITS-1:0] partial_nxt;
  logic [  GROUPS-1:0][CRC_BITS-1:0] partial_r;
  logic [CRC_BITS-1:0]               crc_nxt;

  // group folds
  always_comb begin
    partial_nxt = '0;
    for (int k = 0; k < DATA_W; k++) begin
      partial_nxt[k/GROUP_W] = partial_nxt[k/GROUP_W] ^ (COLUMNS[k] & {CRC_BITS{i_data[k]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      partial_r <= partial_nxt;
    end
  end

  // final fold
  always_comb begin
    crc_nxt = OFFSET;
    for (int g = 0; g < GROUPS; g++) begin
      crc_nxt = crc_nxt ^ partial_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_crc <= crc_nxt;
    end
  end

endmodule
