localparam int PHY_LAT_WORDS = 2;
localparam int HIST_WORDS = 32;
localparam int DIES = 2;
localparam int MAX_MODULES = 2;
// link clocks before a covering ack in which a lone copy of a flit number is taken to be the one received
localparam int DET_COPY_WINDOW = 128;
localparam int DET_LOOP_SAMPLES = 8;
localparam int BEAT_BYTES = DATA_W / 8;

// link clock periods by rate_e, picoseconds
localparam int LINK_PERIOD_PS[4] = '{7504, 3752, 2502, 1876};

function automatic string die_name(int die);
  return die == 0 ? "A" : "B";
endfunction

function automatic int mod(int value, int base);
  int m = value % base;
  return m < 0 ? m + base : m;
endfunction

function automatic int floor_div(int value, int base);
  return (value - mod(value, base)) / base;
endfunction

function automatic int circ_dist(int a, int b, int base);
  int d = mod(a - b, base);
  return d > base / 2 ? base - d : d;
endfunction

function automatic bit chance(int unsigned per_mille);
  return ($urandom % 1000) < per_mille;
endfunction

// probability to a 32-bit threshold for $urandom
function automatic int unsigned rate_threshold(real probability);
  real scaled = probability * 4294967296.0;
  if (scaled >= 4294967295.0) return 32'hFFFF_FFFF;
  if (scaled <= 0.0) return 0;
  return int'(longint'(scaled));
endfunction

function automatic logic [DATA_W-1:0] pattern_data(int unsigned key);
  logic [DATA_W-1:0] data;
  int unsigned x = key * 32'h9E37_79B9 + 32'h7F4A_7C15;
  for (int i = 0; i < DATA_W / 32; i++) begin
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    data[32*i+:32] = x;
  end
  return data;
endfunction

function automatic logic [DATA_W-1:0] random_data();
  logic [DATA_W-1:0] data;
  for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
  return data;
endfunction

class rd2d_phy_cfg;
  int unsigned skew[LANES];
  int unsigned centre[LANES];
  int unsigned width[LANES];
  int unsigned track_phase;
  bit jitter = 1'b1;
  real ber = 0.0;
  real flit_error_rate = 0.0;
  real tag_error_rate = 0.0;
  bit tag_error_hdr_only = 1'b0;
  int drift_period = 0;
  int drift_sign = 1;
  bit dead[LANES];
  int cross_a = -1;
  int cross_b = -1;
  // copy_lane carries copy_from's stream, copy_shift bits later
  int copy_lane = -1;
  int copy_from = -1;
  int copy_shift = 0;
  bit track_stuck = 1'b0;

  // deliberate corruption of the next flits that match, after skipping some
  int unsigned corrupt_flits = 0;
  int unsigned corrupt_skip = 0;
  int corrupt_kind = -1;
  bit corrupt_nak_only = 1'b0;
  // only flits that hold a slot with this tag, -1 for any
  int corrupt_tag = -1;
  // stack whose flits take the injected errors, -1 for any
  int error_stack = -1;
  // a bit of the first message slot of the next DATA flits flipped, with the CRC made good again
  int unsigned cipher_flips = 0;

  function new();
    foreach (skew[l]) begin
      skew[l]   = 0;
      centre[l] = 32;
      width[l]  = 24;
      dead[l]   = 1'b0;
    end
    track_phase = 0;
  endfunction

  function void randomize_lanes(int unsigned max_skew = SKEW_MAX_BITS);
    foreach (skew[l]) begin
      skew[l]   = $urandom_range(max_skew, 0);
      centre[l] = $urandom_range(DCODES - 1, 0);
      width[l]  = $urandom_range(40, 14);
    end
    track_phase = $urandom_range(CCODES - 1, 0);
  endfunction

  // the skew corner: one lane at the limit beside a lane at zero
  function void corner_skew(int lane);
    skew[lane]   = SKEW_MAX_BITS;
    skew[lane+1] = 0;
  endfunction
endclass
