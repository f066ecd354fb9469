module rd2d_hs_check #(
    parameter int unsigned W = 8,
    parameter string NAME = "channel"
) (
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         ready,
    input logic [W-1:0] payload
);

  property p_valid_known;
    @(posedge clk) rst_n |-> !$isunknown(
        valid
    ) && !$isunknown(
        ready
    );
  endproperty

  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_payload_held;
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  property p_payload_known;
    @(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(
        payload
    );
  endproperty

  a_valid_known :
  assert property (p_valid_known)
  else begin
    tb_top.test_errors++;
    $error("%s: valid or ready unknown out of reset", NAME);
  end

  a_valid_held :
  assert property (p_valid_held)
  else begin
    tb_top.test_errors++;
    $error("%s: valid dropped before ready", NAME);
  end

  a_payload_held :
  assert property (p_payload_held)
  else begin
    tb_top.test_errors++;
    $error("%s: payload changed while valid and not ready", NAME);
  end

  a_payload_known :
  assert property (p_payload_known)
  else begin
    tb_top.test_errors++;
    $error("%s: payload unknown while valid", NAME);
  end

endmodule
