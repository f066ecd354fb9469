module rd2d_crypt_rx_check_view
  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
#(
    parameter int unsigned RECORDS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input logic [SEQ_W-1:0] i_seq,
    input logic [SLOTS-1:0][TAG_W-1:0] i_tags,
    input crypt_hdr_t i_crypt,
    input flit_body_t i_slots,
    input logic i_member,
    input logic i_first,
    input logic i_last,
    input stream_mask_t i_secure,
    input stream_mask_t i_first_carry,
    input stream_mask_t i_set,
    input logic i_hash_set,
    input logic [STREAMS-1:0][MAC_CTR_W-1:0] i_ctr,
    input logic [STREAMS-1:0][SLOTS-1:0] i_mask,
    input logic i_error,
    input stream_mask_t i_error_streams,
    input block_t [STREAMS-1:0][SETS-1:0][HASH_POWERS-1:0] i_powers,
    input logic [1:0] i_j0_valid,
    input logic [1:0][$clog2(RECORDS)-1:0] i_j0_ptr,
    input stream_t [1:0] i_j0_stream,
    input block_t [1:0] i_j0_block,
    output logic [$clog2(RECORDS)-1:0] o_head,
    output logic o_failed,
    output logic [SEQ_W-1:0] o_checked_seq,
    output logic o_integrity,
    output stream_mask_t o_integrity_stream,
    output logic o_epoch_checked,
    output logic [RECORDS-1:0][SEQ_W-1:0] o_end_seq
);

  localparam int unsigned RECORD_W = $clog2(RECORDS);

  // The first cycle is a reset, and nothing is compared before it.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  rd2d_crypt_rx_check #(
      .RECORDS(RECORDS)
  ) u_check (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n && started_r),
      .i_clear           (i_clear),
      .i_valid           (i_valid),
      .i_seq             (i_seq),
      .i_tags            (i_tags),
      .i_crypt           (i_crypt),
      .i_slots           (i_slots),
      .i_member          (i_member),
      .i_first           (i_first),
      .i_last            (i_last),
      .i_secure          (i_secure),
      .i_first_carry     (i_first_carry),
      .i_set             (i_set),
      .i_hash_set        (i_hash_set),
      .i_ctr             (i_ctr),
      .i_mask            (i_mask),
      .i_error           (i_error),
      .i_error_streams   (i_error_streams),
      .i_powers          (i_powers),
      .i_j0_valid        (i_j0_valid),
      .i_j0_ptr          (i_j0_ptr),
      .i_j0_stream       (i_j0_stream),
      .i_j0_block        (i_j0_block),
      .o_head            (o_head),
      .o_failed          (o_failed),
      .o_checked_seq     (o_checked_seq),
      .o_integrity       (o_integrity),
      .o_integrity_stream(o_integrity_stream),
      .o_epoch_checked   (o_epoch_checked)
  );

  // The end of a record is compared only for the ended records that still wait for
  // their MAC slots, from the MAC pointer up to the write pointer. These are the only
  // ones read.
  logic [RECORD_W-1:0] waiting;

  assign waiting = u_check.wr_ptr_r - u_check.mac_ptr_r;

  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    logic [RECORD_W-1:0] ahead;

    assign ahead = RECORD_W'(r) - u_check.mac_ptr_r;
    assign o_end_seq[r] = ahead < waiting ? u_check.end_seq_r[r] : '0;
  end

endmodule
