# asap7 libraries time in ps and load in fF
set_units -time ps -capacitance fF

# clocks
create_clock -name link_clk -period 1875 [get_ports i_link_clk]
create_clock -name fab_clk -period 1875 [get_ports i_fab_clk]
create_clock -name sb_clk -period 7500 [get_ports i_sb_clk]

# The three clocks have no phase relation, and every crossing passes a
# synchronizer, a bundle or an async FIFO. Crossings are bounded rather than
# cut. Each path from one clock to another is held to one period of the
# capturing clock, without clock latency, so that layout cannot stretch a
# synchronizer input into its settling time or let a FIFO row or bundle word
# reach its reader after the pointer or request that releases it. Hold is not
# checked between the clocks.
set clock_names {link_clk fab_clk sb_clk}
foreach from_clock $clock_names {
  foreach to_clock $clock_names {
    if {$from_clock ne $to_clock} {
      set to_period [get_property [get_clocks $to_clock] period]
      set_max_delay $to_period -ignore_clock_latency \
          -from [get_clocks $from_clock] -to [get_clocks $to_clock]
      set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
    }
  }
}

# A Gray pointer moves one bit per source cycle. Its bits must land within one
# cycle of either clock, or the reader can sample two steps at once, so pointer
# paths are held to the shorter period. Pointers cross only between the link
# and fabric clocks.
set gray_limit [expr {min([get_property [get_clocks link_clk] period],
                          [get_property [get_clocks fab_clk] period])}]
set_max_delay $gray_limit -ignore_clock_latency \
    -from [get_cells -hierarchical {*gray_r*}] -to [get_cells -hierarchical {*u_sync.stage_r*}]

# A bundle word is held from its request until the acknowledge returns, and the
# reader takes it two capture cycles after the request. One capture period keeps
# the word ahead of that sample.
foreach to_clock $clock_names {
  set to_period [get_property [get_clocks $to_clock] period]
  set_max_delay $to_period -ignore_clock_latency \
      -from [get_cells -hierarchical {*src_data_r*}] -to [get_clocks $to_clock]
}

# port groups
set link_in [get_ports {i_link_rst_n i_ref_pulse i_phy_*}]
set link_out [get_ports {o_phy_*}]
set fab_in [get_ports {i_fab_rst_n i_s_axi_* i_m_axi_* i_s_axis_* i_m_axis_*}]
set fab_out [get_ports {o_s_axi_* o_m_axi_* o_s_axis_* o_m_axis_*}]
set sb_in [get_ports {i_sb_rst_n i_apb_* i_sb_rx_*}]
set sb_out [get_ports {o_apb_* o_irq o_sb_tx_*}]

# phy ports
set_input_delay -clock link_clk -max 375 $link_in
set_input_delay -clock link_clk -min 25 $link_in
set_output_delay -clock link_clk -max 375 $link_out
set_output_delay -clock link_clk -min -20 $link_out

# fabric ports
set_input_delay -clock fab_clk -max 450 $fab_in
set_input_delay -clock fab_clk -min 25 $fab_in
set_output_delay -clock fab_clk -max 450 $fab_out
set_output_delay -clock fab_clk -min -20 $fab_out

# apb, interrupt and sideband wires
set_input_delay -clock sb_clk -max 1875 $sb_in
set_input_delay -clock sb_clk -min 50 $sb_in
set_output_delay -clock sb_clk -max 1875 $sb_out
set_output_delay -clock sb_clk -min -50 $sb_out

# The serial inputs come from the partner die on its own sideband clock and
# enter two-flop synchronizers, so they are not timed.
set_false_path -from [get_ports {i_sb_rx_clk i_sb_rx_data}]

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
