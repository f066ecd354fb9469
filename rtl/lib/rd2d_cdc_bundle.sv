module rd2d_cdc_bundle #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    output logic             o_src_ready,
    input  logic [WIDTH-1:0] i_src_data,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  // four-phase handshake; the data register is stable while req is high
  logic             src_req_r;
  logic [WIDTH-1:0] src_data_r;
  logic             src_ack_sync;
  logic             dst_req_sync;
  logic             dst_ack_r;
  logic [WIDTH-1:0] dst_data_r;
  logic             dst_valid_r;

  // source side
  assign o_src_ready = !src_req_r && !src_ack_sync;

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_req_r <= 1'b0;
    end else if (i_src_valid && o_src_ready) begin
      src_req_r <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (i_src_valid && o_src_ready) begin
      src_data_r <= i_src_data;
    end
  end

  rd2d_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .i_clk   (i_src_clk),
      .i_rst_n (i_src_rst_n),
      .i_d     (dst_ack_r),
      .o_q     (src_ack_sync),
      .o_q_next()
  );

  // destination side
  rd2d_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .i_clk   (i_dst_clk),
      .i_rst_n (i_dst_rst_n),
      .i_d     (src_req_r),
      .o_q     (dst_req_sync),
      .o_q_next()
  );

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_ack_r   <= 1'b0;
      dst_valid_r <= 1'b0;
    end else begin
      dst_ack_r   <= dst_req_sync;
      dst_valid_r <= dst_req_sync && !dst_ack_r;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (dst_req_sync && !dst_ack_r) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_valid = dst_valid_r;
  assign o_dst_data  = dst_data_r;

  // assertions
`ifndef SYNTHESIS
  property p_src_data_stable;
    @(posedge i_src_clk) disable iff (!i_src_rst_n) src_req_r && !src_ack_sync |=> $stable(
        src_data_r
    );
  endproperty
  a_src_data_stable :
  assert property (p_src_data_stable);
`endif

endmodule
