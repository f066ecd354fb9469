package rd2d_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  import rd2d_pkg::*;
  import rd2d_seed_pkg::*;

  import "DPI-C" function int unsigned rd2d_flit_crc(input bit [CRC_COVER_W-1:0] flit);
  import "DPI-C" function int rd2d_reg_addr(input int index);
  import "DPI-C" function int rd2d_reg_field(input int index);
  import "DPI-C" function int unsigned rd2d_id_value();

  `include "rd2d_tb_types.svh"
  `include "rd2d_phy_model.svh"
  `include "rd2d_link_model.svh"
  `include "rd2d_scoreboard.svh"
  `include "rd2d_axi_agents.svh"
  `include "rd2d_stream_agents.svh"
  `include "rd2d_apb_agent.svh"
  `include "rd2d_workload.svh"
  `include "rd2d_env.svh"

endpackage
