// drift tracking and the seed sweep

task automatic run_drift_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "drift": test_drift();
    default: found = 1'b0;
  endcase
endtask

// one step of drift every 10,000 link cycles, from reset on
task automatic test_drift();
  logic [31:0] value;
  logic [31:0] crc;
  int worst = 0;
  expect_clean = 1'b0;
  for (int d = 0; d < DIES; d++) begin
    env.phy_cfg[d].randomize_lanes();
    env.phy_cfg[d].drift_period = 10000;
    env.phy_cfg[d].drift_sign   = d == 0 ? 1 : -1;
  end
  env.set_backpressure(95, 90);
  use_random_streams();
  bring_up();
  traffic(300, 300, 300);
  drain(600000);
  for (int d = 0; d < DIES; d++) begin
    worst = 0;
    read_reg(d, RI_CNT_CRC, crc);
    for (int l = 0; l < LANES; l++) begin
      int error;
      read_reg(d, RI_LANE_BASE, value, 4 * l);
      error = circ_dist(int'(value[rd2d_reg_map::field[RF_LANE_CODE]+:DCODE_W]), env.phy[d].true_centre(l), DCODES);
      if (error > worst) worst = error;
    end
    // a lane code moved down across 0 loses one bit, so each such crossing may cost one flit
    $display(
        "%s: die %s drift %0d steps, worst lane code %0d steps from the centre, %0d CRC errors against %0d downward code wraps, requirement within two steps (make test)",
        test_name, dies[d], env.phy[d].drift, worst, crc, env.phy[d].down_crossings);
    crc = crc - crc_at_linkup[d];
    if (worst > 2 || crc > env.phy[d].down_crossings)
      fail($sformatf(
           "%s: die %s tracking expected within two steps and at most %0d CRC errors, seen %0d and %0d",
           test_name,
           dies[d],
           env.phy[d].down_crossings,
           worst,
           crc
           ));
  end
endtask

