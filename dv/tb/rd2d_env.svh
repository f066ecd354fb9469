class rd2d_env;
  rd2d_phy_cfg phy_cfg[DIES];
  rd2d_phy_model phy[DIES];
  // one model per module and direction, module 0 being phy[d]
  int modules = 1;
  rd2d_phy_cfg mod_cfg[DIES][MAX_MODULES];
  rd2d_phy_model mod_phy[DIES][MAX_MODULES];
  rd2d_link_model model;
  rd2d_scoreboard sb;
  rd2d_axi_manager mgr[DIES];
  rd2d_axi_memory mem[DIES];
  rd2d_axis_source src[DIES];
  rd2d_axis_sink sink[DIES];
  rd2d_apb_agent apb[DIES];
  rd2d_port_monitor mon[DIES];

  logic [31:0] status[DIES];
  bit active[DIES];
  bit poll_on = 1'b1;
  longint unsigned reset_cycle = 0;
  longint unsigned active_cycle[DIES];
  longint unsigned state_since[DIES];
  bit progress_watch = 1'b0;

  // phy[d] is the direction into die d, clocked by die d's link clock
  function new(virtual rd2d_phy_if phy_if[DIES], virtual rd2d_axi_if s_axi[DIES], virtual rd2d_axi_if m_axi[DIES],
               virtual rd2d_axis_if s_axis[DIES], virtual rd2d_axis_if m_axis[DIES], virtual rd2d_apb_if apb_if[DIES],
               virtual rd2d_phy_if module1_if[DIES], int modules);
    rd2d_reg_map::load();
    model = new();
    sb = new(model);
    this.modules = modules;
    for (int d = 0; d < DIES; d++) begin
      string die = die_name(d);
      phy_cfg[d] = new();
      phy[d] = new($sformatf("phy %s->%s", die_name(1 - d), die), phy_if[d], phy_cfg[d]);
      mod_cfg[d][0] = phy_cfg[d];
      mod_phy[d][0] = phy[d];
      if (modules > 1) begin
        mod_cfg[d][1] = new();
        mod_phy[d][1] = new($sformatf("phy %s->%s module 1", die_name(1 - d), die), module1_if[d], mod_cfg[d][1]);
        mod_phy[d][1].module_index = 1;
        mod_phy[d][1].owner = phy[d];
        phy[d].name = $sformatf("phy %s->%s module 0", die_name(1 - d), die);
        for (int m = 0; m < modules; m++) mod_phy[d][m].bonded = 1'b1;
      end
      sb.phy[d] = phy[d];
      mgr[d] = new({"axi manager ", die}, d, s_axi[d]);
      mem[d] = new({"axi memory ", die}, d, m_axi[d]);
      mem[d].sb = sb;
      src[d] = new({"stream source ", die}, d, s_axis[d]);
      sink[d] = new({"stream sink ", die}, m_axis[d]);
      apb[d] = new({"apb ", die}, apb_if[d]);
      mon[d] = new(d, s_axi[d], m_axi[d], s_axis[d], m_axis[d], sb);
      status[d] = '0;
      active[d] = 1'b0;
      active_cycle[d] = 0;
      state_since[d] = 0;
    end
    if (modules > 1)
      for (int d = 0; d < DIES; d++) for (int m = 0; m < modules; m++) mod_phy[d][m].reverse = phy[1-d];
  endfunction

  function longint unsigned link_cycle();
    return phy[0].cycle;
  endfunction

  task start();
    for (int d = 0; d < DIES; d++) begin
      automatic int i = d;
      apb[i].idle();
      if (modules > 1)
        fork
          mod_phy[i][1].run();
        join_none
      fork
        phy[i].run();
        mgr[i].run();
        mem[i].run();
        src[i].run();
        sink[i].run();
        mon[i].run();
      join_none
    end
    fork
      poll();
    join_none
  endtask

  // status of both dies, and the flit check of each transmitter while it is active
  task poll();
    forever begin
      for (int d = 0; d < DIES; d++) begin
        logic [31:0] value;
        if (!poll_on) continue;
        apb[d].read(RI_STATUS, value);
        if (value[rd2d_reg_map::field[RF_STATUS_STATE]+:5] !== status[d][rd2d_reg_map::field[RF_STATUS_STATE]+:5])
          state_since[d] = link_cycle();
        status[d] = value;
        if (value[rd2d_reg_map::field[RF_STATUS_ACTIVE]] === 1'b1 && !active[d]) active_cycle[d] = link_cycle();
        active[d] = value[rd2d_reg_map::field[RF_STATUS_ACTIVE]] === 1'b1;
        for (int m = 0; m < modules; m++) mod_phy[1-d][m].crc_check_en = active[d];
      end
      repeat (8) @(posedge apb[0].vif.clk);
    end
  endtask

  function string state_text(int die);
    logic [4:0] code = status[die][rd2d_reg_map::field[RF_STATUS_STATE]+:5];
    train_state_e state;
    if ($isunknown(code)) return "unknown";
    state = train_state_e'(code);
    return state.name() == "" ? $sformatf("%0d", code) : state.name();
  endfunction

  // a training state held far longer than any step should take
  function int stalled_die(longint unsigned limit);
    if (!progress_watch) return -1;
    for (int d = 0; d < DIES; d++) if (!active[d] && link_cycle() - state_since[d] > limit) return d;
    return -1;
  endfunction

  function string describe();
    string state_a = state_text(0);
    string state_b = state_text(1);
    return $sformatf(
        "die A %s (status %08h), die B %s (status %08h), lanes carrying PRBS or deskew A->B %0d B->A %0d, flits checked %0d/%0d, pending %s",
        state_a,
        status[0],
        state_b,
        status[1],
        phy[1].pattern_lanes,
        phy[0].pattern_lanes,
        phy[1].flits_checked,
        phy[0].flits_checked,
        model.pending()
    );
  endfunction

  task wait_active();
    while (!(active[0] && active[1])) @(posedge apb[0].vif.clk);
  endtask

  task wait_not_active(int die);
    while (active[die]) @(posedge apb[0].vif.clk);
  endtask

  function bit traffic_idle();
    for (int d = 0; d < DIES; d++) if (!mgr[d].idle() || !mem[d].idle() || !src[d].idle()) return 1'b0;
    return model.empty();
  endfunction

  task wait_idle();
    while (!traffic_idle()) @(posedge mgr[0].vif.clk);
  endtask

  function void set_backpressure(int unsigned valid_pct, int unsigned ready_pct);
    for (int d = 0; d < DIES; d++) begin
      mgr[d].valid_pct  = valid_pct;
      mgr[d].ready_pct  = ready_pct;
      mem[d].valid_pct  = valid_pct;
      mem[d].ready_pct  = ready_pct;
      src[d].valid_pct  = valid_pct;
      sink[d].ready_pct = ready_pct;
    end
  endfunction

  function int errors();
    int total = sb.errors;
    for (int d = 0; d < DIES; d++) total += mgr[d].errors + mem[d].errors + apb[d].errors;
    for (int d = 0; d < DIES; d++) for (int m = 0; m < modules; m++) total += mod_phy[d][m].errors;
    return total;
  endfunction

  // monitor figures of the direction into die, over every module
  function longint unsigned flits_checked(int die);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].flits_checked;
    return total;
  endfunction

  function longint unsigned kind_flits(int die, int kind);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].kind_count[kind];
    return total;
  endfunction

  function longint unsigned naks(int die);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].naks;
    return total;
  endfunction

  function longint unsigned injected(int die);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].injected;
    return total;
  endfunction

  function longint unsigned stack_flits(int die, int stack);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].stack_flits[stack];
    return total;
  endfunction

  function longint unsigned stack_kind(int die, int stack, int kind);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].stack_kind[stack][kind];
    return total;
  endfunction

  function longint unsigned stack_naks(int die, int stack);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].stack_naks[stack];
    return total;
  endfunction

  function longint unsigned stack_injected(int die, int stack);
    longint unsigned total = 0;
    for (int m = 0; m < modules; m++) total += mod_phy[die][m].stack_injected[stack];
    return total;
  endfunction

  // every sequence and credit history, after a link reset the test causes
  function void forget_sequences();
    for (int d = 0; d < DIES; d++) begin
      phy[d].last_data_seq = -1;
      phy[d].stack1_data_seq = -1;
    end
  endfunction

  function longint unsigned transfers();
    longint unsigned total = 0;
    for (int d = 0; d < DIES; d++) for (int c = 0; c < MC_COUNT; c++) total += sb.count[c][d];
    return total;
  endfunction

  task read_counter(int die, reg_index_e index, output logic [31:0] value);
    apb[die].read(index, value);
  endtask
endclass
