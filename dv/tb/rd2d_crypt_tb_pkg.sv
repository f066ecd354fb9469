package rd2d_crypt_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  import rd2d_pkg::*;
  import rd2d_crypt_pkg::*;
  import rd2d_crypt_ref_pkg::*;
  import rd2d_tb_pkg::*;

  `include "rd2d_crypt_monitor.svh"

endpackage
