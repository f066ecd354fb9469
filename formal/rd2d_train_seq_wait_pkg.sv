package rd2d_train_seq_wait_pkg;
  import rd2d_pkg::*;

  // Each wait of an attempt, from TS_SB_UP to the end of TS_MARKER, is one of
  // ATTEMPT_WAITS stages that each last one step timeout at most.
  localparam int unsigned ATTEMPT_WAITS = 20;

  function automatic logic [4:0] wait_stage(input train_state_e state, input logic [2:0] phase);
    unique case (state)
      TS_PHY_RATE: wait_stage = 5'd1 + ((phase > 3'd3) ? 5'd3 : 5'(phase));
      TS_CLK_CAL: wait_stage = 5'd5;
      TS_EYE: wait_stage = 5'd6 + ((phase > 3'd1) ? 5'd1 : 5'(phase));
      TS_DESKEW: wait_stage = 5'd8 + ((phase > 3'd1) ? 5'd1 : 5'(phase));
      TS_REPAIR: wait_stage = 5'd10 + ((phase > 3'd2) ? 5'd2 : 5'(phase));
      TS_AGREE: wait_stage = 5'd13 + ((phase > 3'd2) ? 5'd2 : 5'(phase));
      TS_LL_INIT: wait_stage = 5'd16;
      TS_MARKER: wait_stage = 5'd17 + ((phase > 3'd2) ? 5'd2 : 5'(phase));
      default: wait_stage = 5'd0;
    endcase
  endfunction

endpackage
