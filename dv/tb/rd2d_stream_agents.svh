class rd2d_packet;
  bit [TDEST_W-1:0] dest;
  bit [TUSER_W-1:0] user[$];
  int unsigned key;

  function int beats();
    return user.size();
  endfunction

  function s_beat_t beat(int index);
    s_beat_t b;
    b.data = pattern_data(key + index);
    b.dest = dest;
    b.user = user[index];
    b.last = index == user.size() - 1;
    b.stream = '0;
    return b;
  endfunction
endclass

virtual class rd2d_stream_workload;
  pure virtual function rd2d_packet next();
endclass

class rd2d_axis_source;
  string name;
  int die;
  virtual rd2d_axis_if vif;
  rd2d_stream_workload workload;
  int unsigned packets_left = 0;
  int unsigned valid_pct = 100;
  rd2d_packet current;
  int beat = 0;
  bit busy = 1'b0;
  longint unsigned beats_sent = 0;

  function new(string name, int die, virtual rd2d_axis_if vif);
    this.name = name;
    this.die  = die;
    this.vif  = vif;
  endfunction

  function bit idle();
    return packets_left == 0 && current == null && !busy;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.tvalid <= 1'b0;
        current = null;
        beat = 0;
        busy = 1'b0;
        continue;
      end
      step();
    end
  endtask

  function void step();
    if (busy && vif.tready) begin
      busy = 1'b0;
      beats_sent++;
      beat++;
      if (beat == current.beats()) begin
        current = null;
        beat = 0;
      end
    end
    if (current == null && packets_left > 0 && workload != null) begin
      current = workload.next();
      packets_left--;
    end
    if (!busy && current != null && chance(valid_pct * 10)) begin
      vif.t <= current.beat(beat);
      busy = 1'b1;
    end
    vif.tvalid <= busy;
  endfunction
endclass

class rd2d_axis_sink;
  string name;
  virtual rd2d_axis_if vif;
  int unsigned ready_pct = 100;
  int unsigned stall_pct = 0;
  int stall = 0;

  function new(string name, virtual rd2d_axis_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      // long stalls fill the receive buffer behind the port
      if (stall > 0) stall--;
      else if (stall_pct != 0 && chance(stall_pct * 10)) stall = $urandom_range(2000, 200);
      vif.tready <= stall == 0 && chance(ready_pct * 10);
    end
  endtask
endclass
