module rd2d_regs_remote
  import rd2d_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_write,
    input  logic     [APB_ADDR_W-1:0] i_addr,
    input  logic     [          31:0] i_wdata,
    output logic                      o_busy,
    output logic                      o_done,
    output logic                      o_timeout,
    output logic                      o_error,
    output logic     [          31:0] o_rdata,
    output logic                      o_rra_valid,
    output rra_req_t                  o_rra_req,
    input  logic                      i_rra_ready,
    input  logic                      i_rra_rsp_valid,
    input  rra_rsp_t                  i_rra_rsp,
    input  logic                      i_rri_valid,
    input  rra_req_t                  i_rri_req,
    output logic                      o_rri_pending,
    output rra_req_t                  o_rri_req,
    input  logic                      i_rri_access,
    input  logic     [          31:0] i_read_data,
    output logic                      o_rri_rsp_valid,
    output logic     [          31:0] o_rri_rdata
);

  logic rmt_busy_r;
  logic rmt_done_r;
  logic rmt_timeout_r;
  logic rmt_error_r;
  logic [31:0] rmt_rdata_r;
  logic rra_valid_r;
  rra_req_t rra_req_r;
  logic rri_pending_r;
  rra_req_t rri_req_r;
  logic rri_rsp_valid_r;
  logic [31:0] rri_rdata_r;

  // remote access window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmt_busy_r    <= 1'b0;
      rmt_done_r    <= 1'b0;
      rmt_timeout_r <= 1'b0;
      rmt_error_r   <= 1'b0;
      rra_valid_r   <= 1'b0;
    end else if (i_start) begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmt_rdata_r <= '0;
    end else if (rmt_busy_r && i_rra_rsp_valid && !rra_req_r.write && !i_rra_rsp.timeout
                 && !i_rra_rsp.error) begin
      rmt_rdata_r <= i_rra_rsp.rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rra_req_r <= '0;
    end else if (i_start) begin
      rra_req_r.write <= i_write;
      rra_req_r.addr  <= i_addr;
      rra_req_r.wdata <= i_wdata;
    end
  end

  assign o_busy      = rmt_busy_r;
  assign o_done      = rmt_done_r;
  assign o_timeout   = rmt_timeout_r;
  assign o_error     = rmt_error_r;
  assign o_rdata     = rmt_rdata_r;
  assign o_rra_valid = rra_valid_r;
  assign o_rra_req   = rra_req_r;

  // incoming remote access, served in a cycle without an apb access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rri_pending_r   <= 1'b0;
      rri_rsp_valid_r <= 1'b0;
    end else begin
      rri_rsp_valid_r <= i_rri_access;
      if (i_rri_valid) begin
        rri_pending_r <= 1'b1;
      end else if (i_rri_access) begin
        rri_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rri_req_r   <= '0;
      rri_rdata_r <= '0;
    end else begin
      if (i_rri_valid) begin
        rri_req_r <= i_rri_req;
      end
      if (i_rri_access) begin
        rri_rdata_r <= rri_req_r.write ? '0 : i_read_data;
      end
    end
  end

  assign o_rri_pending = rri_pending_r;
  assign o_rri_req = rri_req_r;
  assign o_rri_rsp_valid = rri_rsp_valid_r;
  assign o_rri_rdata = rri_rdata_r;

  // assertions
`ifndef SYNTHESIS
  property p_rra_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rra_valid && !i_rra_ready |=> o_rra_valid && $stable(
        o_rra_req
    );
  endproperty
  a_rra_stable :
  assert property (p_rra_stable);

  property p_rra_rsp_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_rra_rsp_valid |-> rmt_busy_r;
  endproperty
  a_rra_rsp_when_busy :
  assert property (p_rra_rsp_when_busy);

  property p_rri_one_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n) i_rri_valid |-> !rri_pending_r;
  endproperty
  a_rri_one_at_a_time :
  assert property (p_rri_one_at_a_time);

  property p_rri_served;
    @(posedge i_clk) disable iff (!i_rst_n) rri_pending_r |-> ##[0:1] i_rri_access;
  endproperty
  a_rri_served :
  assert property (p_rri_served);
`endif

endmodule
