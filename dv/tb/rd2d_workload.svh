// packets of 256 B to 4 KiB to random destinations
class rd2d_random_workload extends rd2d_stream_workload;
  int unsigned min_beats = 2;
  int unsigned max_beats = 32;
  int unsigned dests = 4;
  int unsigned user_change_pct = 10;
  int unsigned key;

  function new(int die);
    key = (die + 1) << 26;
  endfunction

  virtual function rd2d_packet next();
    rd2d_packet p = new();
    int unsigned beats = $urandom_range(max_beats, min_beats);
    bit [TUSER_W-1:0] user = $urandom;
    p.dest = $urandom % dests;
    p.key  = key;
    key += beats;
    for (int i = 0; i < beats; i++) begin
      if (chance(user_change_pct * 10)) user = $urandom;
      p.user.push_back(user);
    end
    return p;
  endfunction
endclass

// classifier layer mapping of "DaDianNao: A Machine-Learning Supercomputer",
// section V-B2 and Table V: Ni = No = 4096 over four nodes, so every node
// broadcasts its 1,024 input neurons as 64 blocks of sixteen 16-bit neurons.
// four 256-bit blocks fill one beat, so a node's share is a 16-beat packet.
// the forwarding ring passes the shares of the other nodes over the same
// link, so each layer sends three packets, one per originating node.
class rd2d_classifier_workload extends rd2d_stream_workload;
  localparam int NODES = 4;
  localparam int NEURONS_PER_NODE = 1024;
  localparam int NEURONS_PER_BLOCK = 16;
  localparam int BLOCKS_PER_BEAT = DATA_W / (NEURONS_PER_BLOCK * 16);
  localparam int BEATS = NEURONS_PER_NODE / (NEURONS_PER_BLOCK * BLOCKS_PER_BEAT);

  int node;
  int layer = 0;
  int turn  = 0;

  function new(int die);
    node = die;
  endfunction

  virtual function rd2d_packet next();
    rd2d_packet p = new();
    int origin = (node + NODES - turn) % NODES;
    p.dest = origin;
    p.key  = (layer << 12) | (origin << 8);
    for (int i = 0; i < BEATS; i++) p.user.push_back({16'(layer), 16'(i * BLOCKS_PER_BEAT)});
    turn++;
    if (turn == NODES - 1) begin
      turn = 0;
      layer++;
    end
    return p;
  endfunction
endclass

// convolutional layer mapping of the same paper, section V-B2: the only
// traffic between nodes is the halo at the borders of each node's rectangle.
// a 3x3 kernel needs one row or column of each of 16 feature maps, and a
// 64-neuron border of 16-bit neurons is one beat, so a side is a 16-beat
// packet and the corner a one-beat packet.
class rd2d_halo_workload extends rd2d_stream_workload;
  localparam int MAPS = 16;

  int node;
  int layer = 0;
  int side  = 0;

  function new(int die);
    node = die;
  endfunction

  virtual function rd2d_packet next();
    rd2d_packet p = new();
    int beats = side == 2 ? 1 : MAPS;
    p.dest = 8'h10 | side;
    p.key  = 32'h4000_0000 | (node << 20) | (layer << 4) | side;
    for (int i = 0; i < beats; i++) p.user.push_back({8'(node), 8'(side), 16'(layer * MAPS + i)});
    side++;
    if (side == 3) begin
      side = 0;
      layer++;
    end
    return p;
  endfunction
endclass
