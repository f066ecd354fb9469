module tb_crc32;
  import rd2d_pkg::*;

  localparam int unsigned WIDE_W = CRC_COVER_W;
  localparam int unsigned CHECK_W = 72;
  localparam int unsigned RANDOM_VECTORS = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  logic               wide_en;
  logic [ WIDE_W-1:0] wide_data;
  logic [       31:0] wide_crc;
  logic               check_en;
  logic [CHECK_W-1:0] check_data;
  logic [       31:0] check_crc;

  rd2d_crc32 #(
      .DATA_W(WIDE_W)
  ) u_wide (
      .i_clk (i_clk),
      .i_en  (wide_en),
      .i_data(wide_data),
      .o_crc (wide_crc)
  );

  rd2d_crc32 #(
      .DATA_W(CHECK_W)
  ) u_check (
      .i_clk (i_clk),
      .i_en  (check_en),
      .i_data(check_data),
      .o_crc (check_crc)
  );

  // bit-serial reference, reflected, bit 0 of byte 0 first
  function automatic logic [31:0] serial_crc(input logic [WIDE_W-1:0] data,
                                             input int unsigned bits);
    logic [31:0] state;
    state = '1;
    for (int unsigned k = 0; k < bits; k++) begin
      state = (state[0] ^ data[k]) ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
    end
    return ~state;
  endfunction

  logic [31:0] expected_queue[$];
  int unsigned checked;
  int unsigned errors;

  // compare the output two enables after each input
  task automatic present_wide(input logic [WIDE_W-1:0] data, input logic [31:0] expected);
    int unsigned idle;
    idle = $urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : 0;
    repeat (idle) begin
      wide_en   = 1'b0;
      wide_data = {WIDE_W / 32{$urandom()}};
      @(negedge i_clk);
    end
    wide_en   = 1'b1;
    wide_data = data;
    expected_queue.push_back(expected);
    @(negedge i_clk);
    wide_en = 1'b0;
  endtask

  logic [1:0] wide_fill;

  always @(posedge i_clk) begin
    if (wide_en) begin
      if (wide_fill == 2'd2) begin
        if (wide_crc !== expected_queue[0]) begin
          $error("crc mismatch: got %08h expected %08h", wide_crc, expected_queue[0]);
          errors++;
        end
        void'(expected_queue.pop_front());
        checked++;
      end else begin
        wide_fill <= wide_fill + 2'd1;
      end
    end
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge i_clk);
      cycles++;
    end
    $fatal(1, "watchdog expired");
  end

  initial begin
    logic [WIDE_W-1:0] data;
    wide_en    = 1'b0;
    wide_data  = '0;
    wide_fill  = '0;
    check_en   = 1'b0;
    check_data = '0;
    checked    = 0;
    errors     = 0;
    repeat (2) @(negedge i_clk);

    // check value of the ascii digits
    check_data = "987654321";
    check_en   = 1'b1;
    @(negedge i_clk);
    check_data = '0;
    @(negedge i_clk);
    check_en = 1'b0;
    @(negedge i_clk);
    if (check_crc !== 32'hCBF4_3926) begin
      $error("crc of 123456789: got %08h expected cbf43926", check_crc);
      errors++;
    end
    if (serial_crc(WIDE_W'(CHECK_W'("987654321")), CHECK_W) !== 32'hCBF4_3926) begin
      $error("serial model disagrees with the check value");
      errors++;
    end

    // fixed full-width vectors, values from zlib
    present_wide('0, 32'hA663_59F1);
    present_wide('1, 32'hA734_0E2F);
    for (int unsigned b = 0; b < WIDE_W / 8; b++) data[8*b+:8] = 8'(b);
    present_wide(data, 32'h0E84_5022);

    // single bits and random data
    for (int unsigned k = 0; k < WIDE_W; k += 61) begin
      data = '0;
      data[k] = 1'b1;
      present_wide(data, serial_crc(data, WIDE_W));
    end
    for (int unsigned n = 0; n < RANDOM_VECTORS; n++) begin
      for (int unsigned w = 0; w < WIDE_W / 32; w++) data[32*w+:32] = $urandom();
      present_wide(data, serial_crc(data, WIDE_W));
    end

    // two more enables flush the pipeline
    repeat (2) begin
      wide_en   = 1'b1;
      wide_data = '0;
      expected_queue.push_back(32'hA663_59F1);
      @(negedge i_clk);
    end
    wide_en = 1'b0;
    repeat (2) @(negedge i_clk);

    if (errors != 0) $fatal(1, "tb_crc32 failed: %0d errors", errors);
    $display("tb_crc32 passed: %0d wide vectors checked, check value cbf43926 matched", checked);
    $finish;
  end

endmodule
