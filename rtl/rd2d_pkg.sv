package rd2d_pkg;

  // lanes and phy codes
  localparam int unsigned LANES = 68;
  localparam int unsigned LOG_LANES = 64;
  localparam int unsigned HALF_LANES = 32;
  localparam int unsigned SPARE_LANES = 4;
  localparam int unsigned LANE_IDX_W = 7;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned SLIP_W = 5;
  localparam int unsigned DCODE_W = 6;
  localparam int unsigned DCODES = 64;
  localparam int unsigned CCODE_W = 7;
  localparam int unsigned CCODES = 128;
  localparam int unsigned EYE_W = 7;
  localparam int unsigned HYST_W = 8;

  // a code driven in link cycle t first affects the received word of cycle t + PHY_CODE_LAT
  localparam int unsigned PHY_CODE_LAT = 4;

  // phy retiming range and the drift tracker's net moves that request a retrain inside it
  localparam int unsigned PHY_RETIME_UI = 16;
  localparam int unsigned DRIFT_RETRAIN_STEPS = 896;

  // skew limit in bits and the deskew word fifo depth (limit plus two words)
  localparam int unsigned SKEW_MAX_WORDS = 8;
  localparam int unsigned SKEW_MAX_BITS = SKEW_MAX_WORDS * WORD_W + WORD_W - 1;
  localparam int unsigned DESKEW_FIFO_WORDS = SKEW_MAX_WORDS + 3;
  localparam int unsigned DESKEW_PERIOD = 32;

  typedef logic [WORD_W-1:0] lane_word_t;
  typedef logic [DCODE_W-1:0] dcode_t;
  typedef logic [CCODE_W-1:0] ccode_t;

  // prbs-23, x^23 + x^18 + 1
  localparam int unsigned PRBS_W = 23;
  localparam int unsigned PRBS_TAP = 18;

  // rates
  typedef enum logic [1:0] {
    RATE_4G27  = 2'd0,
    RATE_8G53  = 2'd1,
    RATE_12G8  = 2'd2,
    RATE_17G07 = 2'd3
  } rate_e;

  // link width of one direction
  typedef enum logic [1:0] {
    WIDTH_X64    = 2'd0,
    WIDTH_X32_LO = 2'd1,
    WIDTH_X32_HI = 2'd2,
    WIDTH_NONE   = 2'd3
  } width_e;

  typedef struct packed {
    width_e width;
    logic [LANES-1:0] failed;
  } lane_map_t;

  // transmit lane source
  typedef enum logic [1:0] {
    TXM_PRBS   = 2'd0,
    TXM_DESKEW = 2'd1,
    TXM_FLIT   = 2'd2
  } tx_mode_e;

  // flit geometry
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned FLIT_W = FLIT_BYTES * 8;
  localparam int unsigned HALF_FLIT_W = FLIT_W / 2;
  localparam int unsigned HDR_W = 96;
  localparam int unsigned SLOT_W = 128;
  localparam int unsigned SLOTS = 15;
  localparam int unsigned SLOT_IDX_W = 4;
  localparam int unsigned BODY_W = SLOTS * SLOT_W;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_COVER_W = FLIT_W - CRC_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned REPLAY_DEPTH = 64;
  localparam int unsigned CNT_CREDIT_W = 8;

  typedef enum logic [1:0] {
    KIND_IDLE   = 2'd0,
    KIND_DATA   = 2'd1,
    KIND_REPLAY = 2'd2,
    KIND_MARKER = 2'd3
  } flit_kind_e;

  typedef enum logic [TAG_W-1:0] {
    TAG_EMPTY       = 4'd0,
    TAG_AW          = 4'd1,
    TAG_AR          = 4'd2,
    TAG_B           = 4'd3,
    TAG_W_STRB      = 4'd4,
    TAG_W_DATA      = 4'd5,
    TAG_W_DATA_LAST = 4'd6,
    TAG_R_HDR       = 4'd7,
    TAG_R_DATA      = 4'd8,
    TAG_R_DATA_LAST = 4'd9,
    TAG_S_HDR       = 4'd10,
    TAG_S_DATA      = 4'd11,
    TAG_S_DATA_LAST = 4'd12,
    TAG_MAC         = 4'd13
  } slot_tag_e;

  // credit channels, also the order of the credit report rotation
  localparam int unsigned NUM_CH = 6;
  localparam int unsigned CHAN_W = 3;
  typedef enum logic [CHAN_W-1:0] {
    CH_AW = 3'd0,
    CH_W  = 3'd1,
    CH_B  = 3'd2,
    CH_AR = 3'd3,
    CH_R  = 3'd4,
    CH_S  = 3'd5
  } chan_e;

  // crypto header fields, zero in the other builds
  typedef struct packed {
    logic eend;
    logic ksetn;
    logic kset0;
    logic [1:0] sstream;
  } crypt_hdr_t;

  // header, lowest field first on the wire
  typedef struct packed {
    logic rsvd;
    crypt_hdr_t crypt;
    logic [SLOTS-1:0][TAG_W-1:0] tags;
    logic [CNT_CREDIT_W-1:0] credit_count;
    logic [CHAN_W-1:0] credit_ch;
    logic nak;
    logic [SEQ_W-1:0] ack;
    logic [SEQ_W-1:0] seq;
    flit_kind_e kind;
  } flit_hdr_t;

  typedef logic [SLOTS-1:0][SLOT_W-1:0] flit_body_t;

  typedef struct packed {
    logic [CRC_W-1:0] crc;
    flit_body_t slots;
    flit_hdr_t hdr;
  } flit_t;

  // axi and stream widths
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned ID_W = 8;
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned TDEST_W = 8;
  localparam int unsigned TUSER_W = 32;
  localparam int unsigned BEAT_SLOTS = DATA_W / SLOT_W;
  localparam int unsigned MAX_OUTSTANDING = 64;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // aw and ar request, also the slot layout
  typedef struct packed {
    logic [3:0] region;
    logic [3:0] qos;
    logic [2:0] prot;
    logic [3:0] cache;
    logic lock;
    logic [1:0] burst;
    logic [2:0] size;
    logic [LEN_W-1:0] len;
    logic [ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
  } ax_req_t;

  localparam int unsigned AX_REQ_W = $bits(ax_req_t);

  typedef struct packed {
    logic last;
    logic [STRB_W-1:0] strb;
    logic [DATA_W-1:0] data;
  } w_beat_t;

  typedef struct packed {
    logic [1:0] resp;
    logic [ID_W-1:0] id;
  } b_rsp_t;

  typedef struct packed {
    logic last;
    logic [1:0] resp;
    logic [ID_W-1:0] id;
    logic [DATA_W-1:0] data;
  } r_beat_t;

  // stream is the secure stream of the beat's packet in the crypto build, zero otherwise
  typedef struct packed {
    logic [1:0] stream;
    logic last;
    logic [TUSER_W-1:0] user;
    logic [TDEST_W-1:0] dest;
    logic [DATA_W-1:0] data;
  } s_beat_t;

  // slot payloads
  localparam int unsigned B_PER_SLOT = 12;
  localparam int unsigned B_CNT_W = 4;

  typedef struct packed {
    logic [SLOT_W-AX_REQ_W-1:0] rsvd;
    ax_req_t req;
  } ax_slot_t;

  typedef struct packed {
    logic [SLOT_W-B_CNT_W-B_PER_SLOT*$bits(b_rsp_t)-1:0] rsvd;
    b_rsp_t [B_PER_SLOT-1:0] rsp;
    logic [B_CNT_W-1:0] count;
  } b_slot_t;

  typedef struct packed {
    logic [SLOT_W-2-ID_W-1:0] rsvd;
    logic [1:0] resp;
    logic [ID_W-1:0] id;
  } r_hdr_slot_t;

  typedef struct packed {
    logic [SLOT_W-TUSER_W-TDEST_W-1:0] rsvd;
    logic [TUSER_W-1:0] user;
    logic [TDEST_W-1:0] dest;
  } s_hdr_slot_t;

  // receive buffer depths, which are also the initial credits
  localparam int unsigned RXB_DEPTH_AW = 32;
  localparam int unsigned RXB_DEPTH_W = 128;
  localparam int unsigned RXB_DEPTH_B = 64;
  localparam int unsigned RXB_DEPTH_AR = 32;
  localparam int unsigned RXB_DEPTH_R = 128;
  localparam int unsigned RXB_DEPTH_S = 128;
  localparam int unsigned RXB_PTR_W = 8;
  localparam int unsigned CREDIT_W = 8;

  // messages of one channel that one flit may carry
  localparam int unsigned MSG_PER_FLIT = 2;
  // entries of one stack that the merge can hold in one link clock: one each of AW, AR and B and
  // two beats each of W, R and S (bonded build)
  localparam int unsigned HELD_W = 4;
  localparam int unsigned B_SLOTS_PER_FLIT = 1;

  typedef logic [NUM_CH-1:0][CREDIT_W-1:0] credit_vec_t;

  // multiframe counter
  localparam int unsigned MF_W = 8;
  localparam int unsigned OFFSET_W = 8;

  // training sequencer states
  // Code 12 is unused, because software reads these codes and TS_FAILED keeps 13.
  typedef enum logic [4:0] {
    TS_RESET    = 5'd0,
    TS_SB_UP    = 5'd1,
    TS_CAPS     = 5'd2,
    TS_PHY_RATE = 5'd3,
    TS_CLK_CAL  = 5'd4,
    TS_EYE      = 5'd5,
    TS_DESKEW   = 5'd6,
    TS_REPAIR   = 5'd7,
    TS_AGREE    = 5'd8,
    TS_MARKER   = 5'd9,
    TS_LL_INIT  = 5'd10,
    TS_ACTIVE   = 5'd11,
    TS_FAILED   = 5'd13
  } train_state_e;

  // link layer control from the sequencer
  typedef struct packed {
    logic link_reset;
    logic failed;
    logic active;
    logic resume;
  } ll_ctrl_t;

  // sideband
  localparam int unsigned SB_FRAME_W = 64;
  localparam int unsigned SB_CODE_W = 6;
  localparam int unsigned SB_PAYLOAD_W = 48;
  localparam int unsigned SB_CRC_W = 8;
  localparam logic [SB_CRC_W-1:0] SB_CRC_POLY = 8'h07;
  localparam int unsigned SB_OVERSAMPLE = 4;
  localparam int unsigned SB_SESSION_W = 8;

  typedef struct packed {
    logic [SB_CRC_W-1:0] crc;
    logic [SB_PAYLOAD_W-1:0] payload;
    logic [SB_CODE_W-1:0] code;
    logic seq;
    logic ack;
  } sb_frame_t;

  typedef struct packed {
    logic [SB_PAYLOAD_W-1:0] payload;
    logic [SB_CODE_W-1:0] code;
  } sb_msg_t;

  // sideband message codes; link management codes stay inside the sideband
  localparam logic [SB_CODE_W-1:0] SBM_SESSION_QUERY = 6'h01;
  localparam logic [SB_CODE_W-1:0] SBM_SESSION_INFO = 6'h02;
  localparam logic [SB_CODE_W-1:0] SBM_HELLO = 6'h03;
  localparam logic [SB_CODE_W-1:0] SBM_VOID = 6'h04;
  localparam logic [SB_CODE_W-1:0] SBM_CAPS = 6'h10;
  localparam logic [SB_CODE_W-1:0] SBM_STEP = 6'h11;
  localparam logic [SB_CODE_W-1:0] SBM_MAP = 6'h12;
  localparam logic [SB_CODE_W-1:0] SBM_MAP_ECHO = 6'h13;
  localparam logic [SB_CODE_W-1:0] SBM_RETRAIN = 6'h14;
  localparam logic [SB_CODE_W-1:0] SBM_FAIL = 6'h15;
  localparam logic [SB_CODE_W-1:0] SBM_MAP1 = 6'h16;
  localparam logic [SB_CODE_W-1:0] SBM_MAP1_ECHO = 6'h17;
  localparam logic [SB_CODE_W-1:0] SBM_CRYPT = 6'h18;
  localparam logic [SB_CODE_W-1:0] SBM_CTR = 6'h19;
  localparam logic [SB_CODE_W-1:0] SBM_REG_READ = 6'h20;
  localparam logic [SB_CODE_W-1:0] SBM_REG_WRITE = 6'h21;
  localparam logic [SB_CODE_W-1:0] SBM_REG_RDATA = 6'h22;
  localparam logic [SB_CODE_W-1:0] SBM_REG_WACK = 6'h23;

  // training message payloads, each ending in the sender's epoch
  localparam int unsigned TRAIN_EPOCH_W = 3;
  localparam int unsigned TRAIN_BODY_W = SB_PAYLOAD_W - TRAIN_EPOCH_W;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned CAPS_DEPTH_W = 6;
  localparam int unsigned MAP_MAX_FAILED = 4;
  localparam int unsigned MAP_COUNT_W = $clog2(MAP_MAX_FAILED + 1);

  typedef enum logic [2:0] {
    FAIL_NONE     = 3'd0,
    FAIL_TIMEOUT  = 3'd1,
    FAIL_CLK_CAL  = 3'd2,
    FAIL_LANE_MAP = 3'd3,
    FAIL_ECHO     = 3'd4,
    FAIL_D_UNEQUAL = 3'd5,
    FAIL_BUILD    = 3'd6,
    FAIL_CRYPTO   = 3'd7
  } fail_reason_e;

  typedef enum logic [1:0] {
    CRYPT_FAIL_NONE     = 2'd0,
    CRYPT_FAIL_SETTINGS = 2'd1,
    CRYPT_FAIL_KEY      = 2'd2,
    CRYPT_FAIL_BUILD    = 2'd3
  } crypt_fail_e;

  // bonded build: which module carries which link stack in one direction
  typedef enum logic [1:0] {
    PLACE_SPLIT = 2'd0,
    PLACE_M0    = 2'd1,
    PLACE_M1    = 2'd2
  } place_e;

  typedef struct packed {
    logic bonded;
    logic [NUM_CH-1:0][CAPS_DEPTH_W-1:0] depth;
    logic seen_valid;
    logic [TRAIN_EPOCH_W-1:0] seen_epoch;
    logic [TRAIN_EPOCH_W-1:0] epoch;
    logic fresh;
    logic force_x32;
    rate_e rate;
  } caps_payload_t;

  typedef struct packed {
    logic [TRAIN_EPOCH_W-1:0] epoch;
    logic [TRAIN_BODY_W-STEP_W-1:0] unused;
    logic [STEP_W-1:0] step;
  } step_payload_t;

  typedef struct packed {
    logic [TRAIN_BODY_W-MAP_MAX_FAILED*LANE_IDX_W-MAP_COUNT_W-5-1:0] unused;
    logic crypto;
    place_e place;
    logic [MAP_MAX_FAILED-1:0][LANE_IDX_W-1:0] index;
    logic [MAP_COUNT_W-1:0] count;
    width_e width;
  } map_body_t;

  typedef struct packed {
    logic [TRAIN_EPOCH_W-1:0] epoch;
    map_body_t body;
  } map_payload_t;

  typedef struct packed {
    logic [TRAIN_EPOCH_W-1:0] epoch;
    logic [TRAIN_BODY_W-6-1:0] unused;
    crypt_fail_e crypt_reason;
    logic last;
    fail_reason_e reason;
  } fail_payload_t;

  // crypto build: settings and next sequence numbers, and one counter half
  typedef struct packed {
    logic [TRAIN_EPOCH_W-1:0] epoch;
    logic [TRAIN_BODY_W-4-1-2*SEQ_W-1:0] unused;
    logic [SEQ_W-1:0] seq1;
    logic [SEQ_W-1:0] seq0;
    logic bypass;
    logic [3:0] secure;
  } crypt_payload_t;

  typedef struct packed {
    logic [TRAIN_EPOCH_W-1:0] epoch;
    logic [TRAIN_BODY_W-7-32-1:0] unused;
    logic [31:0] count;
    logic failure;
    logic valid;
    logic set;
    logic half;
    logic link_stack;
    logic [1:0] stream;
  } ctr_payload_t;

  typedef union packed {
    caps_payload_t caps;
    step_payload_t step;
    map_payload_t  map;
    fail_payload_t fail;
    crypt_payload_t crypt;
    ctr_payload_t ctr;
  } train_payload_t;

  // run-time configuration, captured by the link domain at each retrain
  typedef struct packed {
    logic [7:0] b_age;
    logic [15:0] step_timeout;
    logic [3:0] attempts;
    logic [3:0] timer_retrain;
    logic [15:0] replay_timer;
    logic [HYST_W-1:0] hyst;
    logic [EYE_W-1:0] min_eye;
    logic [7:0] settle;
    logic [15:0] dwell;
    logic [7:0] weight_stream;
    logic [7:0] weight_axi;
    logic [OFFSET_W-1:0] offset;
    logic lat_det;
    logic force_x32;
    rate_e rate;
  } link_cfg_t;

  localparam link_cfg_t LINK_CFG_DEFAULT = '{
      b_age: 8'd32,
      step_timeout: 16'd2048,
      attempts: 4'd3,
      timer_retrain: 4'd4,
      replay_timer: 16'd512,
      hyst: 8'd8,
      min_eye: EYE_W'(12),
      settle: 8'd16,
      dwell: 16'd512,
      weight_stream: 8'd4,
      weight_axi: 8'd4,
      offset: OFFSET_W'(64),
      lat_det: 1'b0,
      force_x32: 1'b0,
      rate: RATE_17G07
  };

  // link-domain counters, mirrored to the register file
  typedef struct packed {
    logic [31:0] linkup_cycles;
    logic [31:0] stream_drop;
    logic [31:0] retrains;
    logic [31:0] late;
    logic [31:0] timer_expiry;
    logic [31:0] replays;
    logic [31:0] crc_errors;
  } link_cnt_t;

  typedef struct packed {
    logic [DCODE_W-1:0] code;
    logic [EYE_W-1:0] window;
    logic fail_sweep;
    logic fail_corr;
  } lane_stat_t;

  typedef struct packed {
    lane_stat_t [LANES-1:0] lane;
    link_cnt_t cnt;
    lane_map_t tx_map;
    lane_map_t rx_map;
    logic [MF_W-1:0] latency;
    logic offset_small;
    rate_e rate;
    logic active;
    logic failed;
    train_state_e state;
  } link_status_t;

  // bonded build: module 1 and stack 1 copies and the placement, mirrored beside link_status_t
  typedef struct packed {
    lane_stat_t [LANES-1:0] lane;
    logic [31:0] held0;
    logic [31:0] held1;
    logic [31:0] late;
    logic [31:0] timer_expiry;
    logic [31:0] replays;
    logic [31:0] crc_errors;
    lane_map_t tx_map;
    lane_map_t rx_map;
    width_e tx_width;
    width_e rx_width;
    place_e tx_place;
    place_e rx_place;
  } bond_status_t;

  // apb register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_LINK = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_OFFSET = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_WEIGHT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_DWELL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_EYE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_REPLAY = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_TRAIN = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_B_AGE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SB = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_RX_FAIL0 = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_RX_FAIL1 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RX_FAIL2 = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_TX_FAIL0 = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_TX_FAIL1 = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_TX_FAIL2 = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CRC = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REPLAY = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TIMER = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LATE = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RETRAIN = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SB_RETX = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROP = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_LINKUP_CYCLES = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_RMT_ADDR = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_RMT_WDATA = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_RMT_CTRL = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_RMT_STATUS = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_RMT_RDATA = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_LANE_BASE = 12'h100;

  // bonded build only: module 1 and stack 1 copies, and the placement
  localparam logic [APB_ADDR_W-1:0] REG_BOND_STATUS = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_M1_RX_FAIL0 = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_M1_RX_FAIL1 = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_M1_RX_FAIL2 = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_M1_TX_FAIL0 = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_M1_TX_FAIL1 = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_M1_TX_FAIL2 = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] REG_S1_CNT_CRC = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_S1_CNT_REPLAY = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_S1_CNT_TIMER = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_S1_CNT_LATE = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_HELD = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_S1_CNT_HELD = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_M1_LANE_BASE = 12'h300;

  // crypto build only
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_CFG = 12'h600;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_MATCH = 12'h604;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_CTRL = 12'h608;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_STATUS = 12'h60C;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_KEYVALID = 12'h610;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_INTEGRITY = 12'h614;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_EPOCH = 12'h618;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_KEY_BASE = 12'h800;
  localparam logic [APB_ADDR_W-1:0] REG_CRYPT_KEY_LAST = 12'hBFC;

  localparam logic [31:0] RD2D_ID_VALUE = 32'h5244_3244;

  // interrupt causes
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_LINK_UP = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_FAILED = 2;
  localparam int unsigned IRQ_OFFSET_SMALL = 3;
  localparam int unsigned IRQ_CRC_ERR = 4;
  localparam int unsigned IRQ_REMOTE_DONE = 5;
  localparam int unsigned IRQ_CRYPT_W = 20;
  localparam int unsigned IRQ_INTEGRITY = 16;
  localparam int unsigned IRQ_SET_HELD = 17;
  localparam int unsigned IRQ_CTR_MAX = 18;
  localparam int unsigned IRQ_KEY_REFUSED = 19;

  // remote register access, sideband domain
  typedef struct packed {
    logic write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } rra_req_t;

  typedef struct packed {
    logic timeout;
    logic error;
    logic [31:0] rdata;
  } rra_rsp_t;

  // what the training step engine asks of the sequencer in one cycle
  typedef struct packed {
    logic go;
    train_state_e go_state;
    logic next;
    logic [2:0] next_phase;
    logic send;
    logic [SB_CODE_W-1:0] send_code;
    logic [SB_PAYLOAD_W-1:0] send_payload;
    logic fail;
    fail_reason_e fail_reason;
    logic cal_req_set;
    logic cal_req_clear;
    logic track_enable;
    logic tx_mode_set;
    tx_mode_e tx_mode;
    logic rx_map_set;
    logic link_reset_set;
    logic link_reset;
    logic tx_map_set;
    logic rx_enable;
    logic marker_req_set;
    logic marker_req_clear;
    logic [5:1] step_clear;
    logic agreed;
    logic enter_active;
  } step_cmd_t;

  // a sideband message decoded for the training sequencer
  typedef struct packed {
    logic receive;
    logic caps;
    logic caps_new;
    logic caps_seen_now;
    logic fail;
    logic fail_final;
    logic current;
    logic retrain;
    logic step;
    logic [2:0] step_index;
    logic map;
    logic echo;
    logic map1;
    logic echo1;
  } train_msg_t;

  // the partner's capabilities
  typedef struct packed {
    rate_e rate;
    logic x32;
    logic fresh;
    logic bonded;
    credit_vec_t credit;
  } peer_caps_t;

  // crypto build
  localparam int unsigned CRYPT_STREAMS = 4;
  localparam int unsigned CRYPT_STREAM_W = 2;
  localparam int unsigned CRYPT_CTR_W = 64;
  localparam int unsigned EPOCH_LEN_W = 6;
  localparam int unsigned EPOCH_MAX = 32;
  localparam int unsigned EPOCH_DEFAULT = 8;
  localparam int unsigned EPOCH_INDEX_W = 5;
  localparam int unsigned MAC_DISTANCE = 12;
  localparam int unsigned MAC_W = 96;
  localparam int unsigned MAC_CTR_W = 24;

  typedef logic [CRYPT_STREAMS-1:0] stream_mask_t;
  typedef logic [CRYPT_CTR_W-1:0] crypt_ctr_t;

  typedef struct packed {
    logic [MAC_CTR_W-1:0] ctr;
    logic [SLOT_W-MAC_CTR_W-CRYPT_STREAM_W-MAC_W-1:0] rsvd;
    logic [CRYPT_STREAM_W-1:0] stream;
    logic [MAC_W-1:0] mac;
  } mac_slot_t;

  // shadowed settings
  typedef struct packed {
    logic [EPOCH_LEN_W-1:0] epoch;
    stream_mask_t secure;
  } crypt_cfg_t;

  typedef struct packed {
    logic [TDEST_W-1:0] mask3;
    logic [TDEST_W-1:0] value3;
    logic [TDEST_W-1:0] mask2;
    logic [TDEST_W-1:0] value2;
  } crypt_match_t;

  localparam crypt_cfg_t CRYPT_CFG_DEFAULT = '{epoch: EPOCH_LEN_W'(EPOCH_DEFAULT), secure: '0};
  localparam crypt_match_t CRYPT_MATCH_DEFAULT = '{
      mask3: '0,
      value3: '1,
      mask2: '0,
      value2: '1
  };

  // link-domain status and events, mirrored to the register file
  typedef struct packed {
    logic [31:0] cnt_epoch;
    logic [1:0][CRYPT_STREAMS-1:0][1:0] key_valid;
    stream_mask_t integrity;
    stream_mask_t ctr_max;
    stream_mask_t switch_pending;
    stream_mask_t rx_set;
    stream_mask_t tx_set;
    logic set_held;
    logic bypass;
    stream_mask_t secure;
  } crypt_status_t;

  typedef struct packed {
    logic key_refused;
    logic ctr_max;
    logic set_held;
    logic integrity;
    logic epoch_checked;
  } crypt_event_t;

  // one stream's counter exchange, from the sequencer to the receive side
  typedef struct packed {
    logic valid;
    logic link_stack;
    logic [CRYPT_STREAM_W-1:0] stream;
    crypt_ctr_t ctr;
    logic set;
    logic key_valid;
    logic failure;
  } crypt_exchange_t;

  // what travels beside a packed flit from the packer to the send unit
  typedef struct packed {
    crypt_ctr_t [CRYPT_STREAMS-1:0] ctr;
    stream_mask_t secure;
    logic [EPOCH_INDEX_W-1:0] index;
    logic first;
    logic member;
    logic [SEQ_W-1:0] seq;
    crypt_hdr_t hdr;
  } crypt_pack_t;

endpackage
