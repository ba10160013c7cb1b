// Gustavia-ROC shared types

package gr_pkg;

  // Build selection
  typedef enum logic {
    BUILD_CONT  = 1'b0,
    BUILD_TRAIN = 1'b1
  } build_e;

  localparam int CONT_CHANNELS = 64;
  localparam int CONT_COLUMNS = 32;
  localparam int TRAIN_CHANNELS = 36;
  localparam int TRAIN_COLUMNS = 16;

  // Widths sized for the larger build
  localparam int CH_MAX = 64;
  localparam int COL_MAX = 32;
  localparam int CH_W = 6;
  localparam int COL_W = 5;
  localparam int NCOL_W = 6;
  localparam int TS_W = 9;
  localparam int BCID_W = 12;
  localparam int WRAP_W = 4;
  localparam int EVNUM_W = 24;
  localparam int ORBIT_W = 16;
  localparam int CODE_W = 12;
  localparam int RES_W = 3;
  localparam int RES_MIN = 8;
  localparam int RES_MAX = 12;
  localparam int WORD_W = 32;
  localparam int WCNT_W = 9;
  localparam int OFFSET_W = 2;
  localparam int GAINS = 2;
  localparam int MAX_MATCH = 4;
  localparam int AQ_DEPTH = 16;
  localparam int OVF_DEPTH = 8;
  localparam int DERAND_DEPTH = 512;
  localparam int UPLINK_FIFO_DEPTH = 16;
  localparam int FAULT_COUNT_W = 4;
  localparam int PULSE_COUNT_W = 7;
  localparam int AQ_LEVEL_W = 5;

  typedef logic [TS_W-1:0] ts_t;
  typedef logic [BCID_W-1:0] bcid_t;
  typedef logic [WRAP_W-1:0] wrap_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [NCOL_W-1:0] ncol_t;
  typedef logic [CH_W-1:0] ch_t;
  typedef logic [EVNUM_W-1:0] evnum_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [RES_W-1:0] res_t;
  typedef logic [WCNT_W-1:0] wcnt_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [CH_MAX-1:0] chmask_t;
  typedef logic [COL_MAX-1:0] colmask_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [FAULT_COUNT_W-1:0] fault_count_t;

  // Count step with room for a pulse in every core cycle of a 5 MHz bunch period
  typedef logic [PULSE_COUNT_W-1:0] pulse_count_t;

  // Fast command codes (data nibble of the extended Hamming code)
  typedef enum logic [3:0] {
    CMD_IDLE       = 4'h0,
    CMD_BC0        = 4'h1,
    CMD_ACCEPT     = 4'h2,
    CMD_ACCEPT_BC0 = 4'h3,
    CMD_CAL_PULSE  = 4'h4,
    CMD_RESYNC     = 4'h5,
    CMD_ECR        = 4'h6
  } fcmd_e;

  // Encode a data nibble as c[7:0]: c[6:0] Hamming(7,4) positions 1..7, c[7] even parity
  function automatic logic [7:0] fcmd_encode(logic [3:0] data);
    logic [7:0] code;
    code[2] = data[0];
    code[4] = data[1];
    code[5] = data[2];
    code[6] = data[3];
    code[0] = code[2] ^ code[4] ^ code[6];
    code[1] = code[2] ^ code[5] ^ code[6];
    code[3] = code[4] ^ code[5] ^ code[6];
    code[7] = ^code[6:0];
    return code;
  endfunction

  // Decoded command of one bunch
  typedef struct packed {
    logic accept;
    logic bc0;
    logic cal_pulse;
    logic resync;
    logic ecr;
  } fcmd_dec_t;

  // Event flags, as carried in the second header word
  typedef struct packed {
    logic no_stamp;
    logic bcid_unknown;
    logic ped_stale;
    logic config_change;
    logic soft_reset;
    logic conv_stuck;
    logic conv_timeout;
    logic cmd_error;
    logic truncated;
    logic overflow;
    logic data_lost;
  } flags_t;

  localparam int FLAGS_W = $bits(flags_t);

  // Source of the time field of a channel word
  typedef enum logic {
    TIME_SRC_WILK = 1'b0,
    TIME_SRC_FINE = 1'b1
  } time_src_e;

  // Gain selection: the analog half's gain, or both gains converted with the
  // pick by the switch level or fixed
  typedef enum logic [1:0] {
    GAIN_MODE_EXTERNAL = 2'd0,
    GAIN_MODE_AUTO     = 2'd1,
    GAIN_MODE_HIGH     = 2'd2,
    GAIN_MODE_LOW      = 2'd3
  } gain_mode_e;

  localparam logic GAIN_LOW = 1'b0;
  localparam logic GAIN_HIGH = 1'b1;
  localparam code_t GAIN_SWITCH_RESET = 12'hF00;

  // Core settings carried by a CONFIG entry; index 0 of the per-gain enables is the low gain
  typedef struct packed {
    chmask_t ch_mask;
    res_t res_code;
    logic [7:0] ramp_reset;
    logic [7:0] ramp_settle;
    logic [GAINS-1:0] ped_sub_en;
    logic [GAINS-1:0] ped_sup_en;
    wcnt_t trunc_limit;
    wcnt_t derand_high_water;
    time_src_e time_src;
    gain_mode_e gain_mode;
    code_t gain_switch;
  } core_cfg_t;

  localparam int CORE_CFG_W = $bits(core_cfg_t);

  localparam core_cfg_t CORE_CFG_RESET = '{
      ch_mask: '0,
      res_code: res_t'(RES_MAX - RES_MIN),
      ramp_reset: 8'd40,
      ramp_settle: 8'd40,
      ped_sub_en: '0,
      ped_sup_en: '0,
      trunc_limit: wcnt_t'(511),
      derand_high_water: wcnt_t'(384),
      time_src: TIME_SRC_WILK,
      gain_mode: GAIN_MODE_EXTERNAL,
      gain_switch: GAIN_SWITCH_RESET
  };

  // Tagged stream entries, bunch domain to core
  typedef enum logic [1:0] {
    ENT_EVENT  = 2'd0,
    ENT_COLUMN = 2'd1,
    ENT_CONFIG = 2'd2
  } ent_tag_e;

  localparam int PAYLOAD_W = 152;

  typedef struct packed {
    logic [PAYLOAD_W-NCOL_W-EVNUM_W-BCID_W-FLAGS_W-1:0] pad;
    ncol_t ncol;
    evnum_t evnum;
    bcid_t bcid;
    flags_t flags;
  } ent_event_t;

  typedef struct packed {
    col_t col;
    bcid_t bcid;
    wrap_t wrap;
    offset_t offset;
    logic last;
    chmask_t hit;
    chmask_t gain;
  } ent_column_t;

  typedef struct packed {
    logic [PAYLOAD_W-CORE_CFG_W-1:0] pad;
    core_cfg_t cfg;
  } ent_config_t;

  typedef struct packed {
    ent_tag_e tag;
    logic [PAYLOAD_W-1:0] payload;
  } stream_t;

  localparam int STREAM_W = $bits(stream_t);

  // Return entries, core to bunch domain
  typedef enum logic [1:0] {
    RET_COLUMN    = 2'd0,
    RET_EVENT_END = 2'd1
  } ret_kind_e;

  typedef struct packed {
    ret_kind_e kind;
    col_t col;
  } ret_t;

  localparam int RET_W = $bits(ret_t);

  // Uplink FIFO word, core to bunch domain
  typedef struct packed {
    logic  sof;
    logic  eof;
    word_t data;
  } upw_t;

  localparam int UPW_W = $bits(upw_t);

  // Frame words
  localparam word_t IDLE_WORD = 32'hBCBC_BCBC;
  localparam word_t FILL_WORD = 32'hF1F1_F1F1;
  localparam logic [3:0] HEADER_MARKER = 4'hA;
  localparam logic [3:0] COLUMN_MARKER = 4'hC;
  localparam logic [3:0] EOE_MARKER = 4'hE;
  localparam int EOE_EVNUM_W = 16;
  localparam int HITCNT_W = 9;

  typedef struct packed {
    logic [3:0] marker;
    time_src_e time_src;
    res_t res_code;
    evnum_t evnum;
  } header0_t;

  typedef struct packed {
    bcid_t  bcid;
    flags_t flags;
    wcnt_t  wcount;
  } header1_t;

  typedef struct packed {
    logic [3:0] marker;
    gain_mode_e gain_mode;
    logic [4:0] reserved_hi;
    col_t col;
    logic [5:0] reserved_mid;
    offset_t offset;
    logic reserved_lo;
    logic [6:0] kept;
  } column_word_t;

  typedef struct packed {
    ch_t   ch;
    logic  hit;
    logic  gain;
    code_t charge;
    code_t time_code;
  } channel_word_t;

  typedef struct packed {
    logic [3:0] marker;
    logic [HITCNT_W-1:0] hit_count;
    logic truncated;
    logic conv_error;
    logic data_lost;
    logic [EOE_EVNUM_W-1:0] evnum;
  } eoe_word_t;

  // Core-internal stream, gr_wilk to gr_ped to gr_evb
  typedef enum logic [2:0] {
    CORE_EVENT   = 3'd0,
    CORE_CONFIG  = 3'd1,
    CORE_COLUMN  = 3'd2,
    CORE_CHANNEL = 3'd3,
    CORE_COL_END = 3'd4
  } core_tag_e;

  // The picked gain and its code, and the other gain's code for a statistics run
  typedef struct packed {
    code_t other_code;
    ch_t   ch;
    logic  hit;
    logic  gain;
    code_t charge;
    code_t time_code;
    logic  timeout;
    logic  stuck;
    logic  ped_stale;
  } core_channel_t;

  typedef struct packed {
    core_tag_e tag;
    logic [PAYLOAD_W-1:0] payload;
  } core_ent_t;

  localparam int CORE_ENT_W = $bits(core_ent_t);

  // COL_END payload: column in the low bits, then the column's flags
  localparam int COL_END_TIMEOUT = COL_W;
  localparam int COL_END_STUCK = COL_W + 1;
  localparam int COL_END_STALE = COL_W + 2;
  localparam int COL_END_NO_STAMP = COL_W + 3;

  localparam int UPF_LEVEL_W = $clog2(UPLINK_FIFO_DEPTH) + 1;

  // Pedestal table entry, 12-bit weight with four fractional bits
  localparam int PED_W = 16;
  localparam int NSIG_W = 5;
  localparam res_t RES_TAG_ANY = 3'd7;

  typedef struct packed {
    res_t res_tag;
    logic [7:0] reserved;
    logic [NSIG_W-1:0] nsig;
    logic [PED_W-1:0] ped;
    logic [PED_W-1:0] rms;
    logic [PED_W-1:0] thr;
  } ped_entry_t;

  localparam ped_entry_t PED_ENTRY_RESET = '{
      res_tag: RES_TAG_ANY,
      reserved: '0,
      nsig: 5'd12,
      ped: '0,
      rms: '0,
      thr: '0
  };

  // Indirect access through the mailbox
  typedef enum logic [3:0] {
    IND_PED_TABLE = 4'd0,
    IND_CORE_COUNTERS = 4'd1,
    IND_STATISTICS = 4'd2,
    IND_TP_SETTINGS = 4'd3
  } ind_target_e;

  typedef struct packed {
    logic write;
    ind_target_e target;
    logic [11:0] index;
    logic [63:0] data;
  } ind_req_t;

  typedef struct packed {
    logic error;
    logic [63:0] data;
  } ind_rsp_t;

  localparam int IND_REQ_W = $bits(ind_req_t);
  localparam int IND_RSP_W = $bits(ind_rsp_t);

  // Core counter indices
  localparam int CCNT_COLUMNS = 0;
  localparam int CCNT_TIMEOUTS = 1;
  localparam int CCNT_STUCK = 2;
  localparam int CCNT_EVENTS = 3;
  localparam int CCNT_TRUNCATED = 4;
  localparam int CCNT_PED_STALE = 5;
  localparam int CCNT_COUNT = 6;

  // Statistics window indices
  localparam int STAT_CONTROL = 0;
  localparam int STAT_MASK = 1;
  localparam int STAT_UNFILLED = 2;

  // Trigger-primitive settings window indices
  localparam int TP_IND_CHANNEL_BASE = 0;
  localparam int TP_IND_THR_BASE = 64;
  localparam int TP_IND_COUNT = 68;

  // Register addresses
  localparam logic [7:0] GR_REG_CHIP_ID = 8'h00;
  localparam logic [7:0] GR_REG_BUILD_INFO = 8'h01;
  localparam logic [7:0] GR_REG_CTRL = 8'h02;
  localparam logic [7:0] GR_REG_SOFT_RESET = 8'h03;
  localparam logic [7:0] GR_REG_LATENCY = 8'h04;
  localparam logic [7:0] GR_REG_WINDOW = 8'h05;
  localparam logic [7:0] GR_REG_DEPTH = 8'h06;
  localparam logic [7:0] GR_REG_TRIG_CTRL = 8'h07;
  localparam logic [7:0] GR_REG_BC0_OFFSET = 8'h08;
  localparam logic [7:0] GR_REG_RATE_WINDOW = 8'h0A;
  localparam logic [7:0] GR_REG_RATE_LIMIT = 8'h0C;
  localparam logic [7:0] GR_REG_AQ_HIGH_WATER = 8'h0E;
  localparam logic [7:0] GR_REG_UPLINK_GAP = 8'h0F;
  localparam logic [7:0] GR_REG_CH_MASK = 8'h10;
  localparam logic [7:0] GR_REG_AUTOMASK = 8'h18;
  localparam logic [7:0] GR_REG_RESOLUTION = 8'h20;
  localparam logic [7:0] GR_REG_RAMP_RESET = 8'h21;
  localparam logic [7:0] GR_REG_RAMP_SETTLE = 8'h22;
  localparam logic [7:0] GR_REG_PED_CTRL = 8'h23;
  localparam logic [7:0] GR_REG_TRUNC_LIMIT = 8'h24;
  localparam logic [7:0] GR_REG_DERAND_HW = 8'h26;
  localparam logic [7:0] GR_REG_FE_SETTLE = 8'h28;
  localparam logic [7:0] GR_REG_ADC_SETTLE = 8'h2A;
  localparam logic [7:0] GR_REG_HOLD_LIMIT = 8'h2C;
  localparam logic [7:0] GR_REG_TP_CTRL = 8'h2E;
  localparam logic [7:0] GR_REG_IND_ADDR = 8'h30;
  localparam logic [7:0] GR_REG_IND_DATA = 8'h32;
  localparam logic [7:0] GR_REG_IND_CMD = 8'h3A;
  localparam logic [7:0] GR_REG_IND_STATUS = 8'h3B;
  localparam logic [7:0] GR_REG_FINE_CTRL = 8'h3C;
  localparam logic [7:0] GR_REG_GAIN_CTRL = 8'h3E;
  localparam logic [7:0] GR_REG_BCID = 8'h40;
  localparam logic [7:0] GR_REG_EVENT_COUNT = 8'h42;
  localparam logic [7:0] GR_REG_ORBIT = 8'h45;
  localparam logic [7:0] GR_REG_STATUS = 8'h47;
  localparam logic [7:0] GR_REG_FREE_COLUMNS = 8'h48;
  localparam logic [7:0] GR_REG_AQ_LEVEL = 8'h49;
  localparam logic [7:0] GR_REG_TRAIN_PHASE = 8'h4A;
  localparam logic [7:0] GR_REG_CNT_FCMD_SEC = 8'h50;
  localparam logic [7:0] GR_REG_CNT_FCMD_DED = 8'h52;
  localparam logic [7:0] GR_REG_CNT_BLIND = 8'h54;
  localparam logic [7:0] GR_REG_CNT_OVERFLOW = 8'h56;
  localparam logic [7:0] GR_REG_CNT_VETO = 8'h58;
  localparam logic [7:0] GR_REG_CNT_AUTOMASK = 8'h5A;
  localparam logic [7:0] GR_REG_CNT_CONV_TIMEOUT = 8'h5C;
  localparam logic [7:0] GR_REG_CNT_CONV_STUCK = 8'h5E;
  localparam logic [7:0] GR_REG_CNT_TRUNCATED = 8'h60;
  localparam logic [7:0] GR_REG_CNT_WRONG_PHASE = 8'h62;
  localparam logic [7:0] GR_REG_CNT_SRESET_LOST = 8'h64;
  localparam logic [7:0] GR_REG_CNT_FRAMES = 8'h66;
  localparam logic [7:0] GR_REG_CNT_PED_STALE = 8'h6A;
  localparam logic [7:0] GR_REG_CNT_DROPPED_HITS = 8'h6C;
  localparam logic [7:0] GR_REG_CNT_TP_LOST = 8'h6E;
  localparam logic [7:0] GR_REG_CNT_TP_MISSING = 8'h70;
  localparam logic [7:0] GR_REG_CNT_FINE_BAD_TAPS = 8'h72;
  localparam logic [7:0] GR_REG_CNT_FINE_NO_STAMP = 8'h74;
  localparam logic [7:0] GR_REG_CNT_FINE_NO_BUNCH = 8'h76;
  localparam logic [7:0] GR_REG_CNT_FINE_LOCK_LOSS = 8'h78;
  localparam logic [7:0] GR_REG_CNT_GAIN_LOW = 8'h7A;
  localparam logic [7:0] GR_REG_CNT_SEU_REG = 8'h7C;
  localparam logic [7:0] GR_REG_CNT_SEU_SHADOW = 8'h7E;
  localparam logic [7:0] GR_REG_CNT_SHADOW_ERR = 8'h80;
  localparam logic [7:0] GR_REG_CNT_REG_CRC_ERR = 8'h82;
  localparam logic [7:0] GR_REG_CNT_TAB_CRC_ERR = 8'h84;
  localparam logic [7:0] GR_REG_CRC_CTRL = 8'h86;
  localparam logic [7:0] GR_REG_CRC_STATUS = 8'h87;
  localparam logic [7:0] GR_REG_REG_CRC = 8'h88;
  localparam logic [7:0] GR_REG_REG_CRC_REF = 8'h8C;
  localparam logic [7:0] GR_REG_REG_CRC_PASSES = 8'h90;
  localparam logic [7:0] GR_REG_TAB_CRC_PASSES = 8'h91;
  localparam logic [7:0] GR_REG_TAB_CRC = 8'h94;
  localparam logic [7:0] GR_REG_TAB_CRC_REF = 8'h98;

  // Register fields
  localparam int CRC_CTRL_REG_CHECK = 0;
  localparam int CRC_CTRL_TAB_CHECK = 1;
  localparam int CRC_STATUS_REG_CRC_ERR = 0;
  localparam int CRC_STATUS_TAB_CRC_ERR = 1;
  localparam int CRC_STATUS_SHADOW_ERR = 2;
  localparam int CTRL_RUN = 0;
  localparam int CTRL_CAL_EN = 1;
  localparam int CTRL_PWR_FORCE = 2;
  localparam int SOFT_RESET_BX = 0;
  localparam int SOFT_RESET_CORE = 1;
  localparam int TRIG_EXT_EN = 0;
  localparam int TRIG_VALID_EN = 1;
  localparam int TRIG_AUTOMASK_EN = 2;
  localparam int PED_SUB_LOW = 0;
  localparam int PED_SUB_HIGH = 1;
  localparam int PED_SUP_LOW = 2;
  localparam int PED_SUP_HIGH = 3;
  localparam int IND_CMD_READ = 0;
  localparam int IND_CMD_WRITE = 1;
  localparam int IND_STATUS_BUSY = 0;
  localparam int IND_STATUS_NOT_READY = 1;
  localparam int IND_STATUS_ERROR = 2;
  localparam int STATUS_RUNNING = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_SRESET = 2;
  localparam int STATUS_CORE_RESET = 3;
  localparam int STATUS_TRAIN_PHASE = 4;
  localparam int STATUS_FINE_LOCK = 5;
  localparam int FINE_CTRL_TIME_SRC = 0;
  localparam int GAIN_CTRL_MODE_LSB = 0;
  localparam int GAIN_CTRL_SWITCH_LSB = 4;
  localparam logic [15:0] GAIN_CTRL_RESET = {GAIN_SWITCH_RESET, 4'h0};
  localparam int TP_CTRL_ENABLE = 0;
  localparam int TP_CTRL_LATENCY_LSB = 8;

  // I2C target address: fixed upper bits, chip-ID straps below
  localparam logic [2:0] I2C_ADDR_BASE = 3'b101;

  // Bunch-domain settings loaded into the shadows at a phase boundary
  typedef struct packed {
    logic [7:0] latency;
    logic [1:0] window;
    ncol_t depth;
    logic ext_trig_en;
    logic valid_en;
    logic automask_en;
    logic [15:0] rate_window;
    logic [15:0] rate_limit;
    logic [4:0] aq_high_water;
    chmask_t ch_mask;
    logic [15:0] fe_settle;
    logic [15:0] adc_settle;
    logic [15:0] hold_limit;
  } bx_cfg_t;

  // Direct (not shadowed) settings
  typedef struct packed {
    logic run;
    logic cal_en;
    logic pwr_force;
    bcid_t bc0_offset;
    logic [7:0] uplink_gap;
  } direct_cfg_t;

  // Train run phases
  typedef enum logic [2:0] {
    PHASE_IDLE        = 3'd0,
    PHASE_ACQUISITION = 3'd1,
    PHASE_CONVERSION  = 3'd2,
    PHASE_CONVERTED   = 3'd3,
    PHASE_READOUT     = 3'd4,
    PHASE_DONE        = 3'd5
  } train_phase_e;

  // Train map and chain record
  localparam int TRAIN_NUM_W = 14;
  localparam int MAP_HITCNT_W = 10;
  localparam int CHAIN_WORD_W = 16;
  localparam int CHAIN_EOE_W = 32;
  localparam int CHAIN_NCOL_W = 5;
  localparam logic [2:0] CHAIN_START_MARKER = 3'b101;
  localparam logic [1:0] CHAIN_EOE_MARKER = 2'b11;

  typedef logic [TRAIN_NUM_W-1:0] train_num_t;

  typedef struct packed {
    logic [2:0] marker;
    logic [CHAIN_NCOL_W-1:0] ncol;
    logic [7:0] chip_id;
  } chain_header_t;

  typedef struct packed {
    wrap_t wrap;
    bcid_t bcid;
  } chain_bcid_t;

  typedef struct packed {
    gain_mode_e gain_mode;
    logic hit;
    logic gain;
    code_t code;
  } chain_data_t;

  // Train map slot: one channel of one filled column
  typedef struct packed {
    logic  hit;
    logic  gain;
    code_t charge;
    code_t time_code;
  } map_word_t;

  typedef struct packed {
    logic [1:0] marker;
    logic conv_fault;
    logic ped_stale;
    logic truncated;
    logic no_map;
    logic soft_reset;
    logic saturated;
    logic [MAP_HITCNT_W-1:0] hit_count;
    train_num_t train;
  } chain_eoe_t;

  // Trigger primitives
  localparam int TP_CELLS = 4;
  localparam int TP_CELL_W = 2;
  localparam int TP_CHANNELS_PER_CELL = CONT_CHANNELS / TP_CELLS;
  localparam int TP_TOT_W = 8;
  localparam int TP_TOT_MAX = 255;
  localparam int TP_OFFSET_W = 8;
  localparam int TP_SUM_W = 14;
  localparam int TP_SUM_MAX = 16383;
  localparam int TP_EXP_W = 4;
  localparam int TP_MANT_W = 3;
  localparam int TP_CODE_W = TP_EXP_W + TP_MANT_W;
  localparam int TP_SLOTS = 64;
  localparam int TP_SLOT_W = 6;
  localparam int TP_QUEUE_DEPTH = 2;
  localparam int TP_FINAL_AGE = 35;
  localparam int TP_LAT_W = 6;
  localparam int TP_LAT_MIN = TP_FINAL_AGE + 3;
  localparam int TP_LAT_MAX = 63;
  localparam int TP_LAT_RESET = 40;
  localparam int TP_BCID_W = 3;
  localparam int TP_START_IDLE = 2;
  localparam word_t TP_IDLE_WORD = 32'h8FFF_FFFF;

  typedef logic [TP_SUM_W-1:0] tp_sum_t;
  typedef logic [TP_CODE_W-1:0] tp_code_t;
  typedef logic [TP_SLOT_W-1:0] tp_slot_t;
  typedef logic [TP_CELL_W-1:0] tp_cell_t;
  typedef logic [TP_LAT_W-1:0] tp_lat_t;

  // Result array entry, written by the core and read by the link
  typedef struct packed {
    ts_t tag;
    logic error;
    tp_code_t [TP_CELLS-1:0] code;
  } tp_entry_t;

  localparam int TP_ENTRY_W = $bits(tp_entry_t);

  // Link word
  typedef struct packed {
    logic error;
    logic [TP_BCID_W-1:0] bcid;
    tp_code_t [TP_CELLS-1:0] code;
  } tp_word_t;

  // Channel entry of the settings window
  typedef struct packed {
    logic enable;
    tp_cell_t cell_index;
    logic [TP_OFFSET_W-1:0] offset;
  } tp_channel_cfg_t;

  // Link settings, from the shadow of TP_CTRL
  typedef struct packed {
    logic enable;
    tp_lat_t latency;
  } tp_ctrl_t;

  localparam tp_ctrl_t TP_CTRL_RESET = '{enable: 1'b0, latency: tp_lat_t'(TP_LAT_RESET)};

  // Fine time stamps
  localparam int FINE_REGS = 65;
  localparam int FINE_REF = 64;
  localparam int FINE_SEL_W = 7;
  localparam int FINE_TAPS = 32;
  localparam int FINE_PHASE_W = 5;
  localparam int FINE_COUNT_W = 9;
  localparam int FINE_CYCLE_W = 11;
  localparam int FINE_TIME_W = FINE_CYCLE_W + FINE_PHASE_W;
  localparam int FINE_STAMP_W = 12;
  localparam int FINE_GUARD = 32;
  localparam int FINE_STAMP_MIN = -FINE_GUARD;
  localparam int FINE_STAMP_MAX = 339;
  localparam int FINE_AGE_MAX = 480;
  localparam int FINE_HOLDOFF = 5;
  localparam int FINE_RELOCK_WAIT = 3;
  localparam int FINE_RUN_MIN = 12;
  localparam int FINE_RUN_MAX = 20;
  localparam int FINE_HIST = 32;
  localparam int FINE_HIST_W = 5;
  localparam int FINE_HQ_DEPTH = 16;
  localparam int FINE_HQ_SLACK = 6;
  localparam int FINE_PLACE_WAIT = 24;
  localparam int FINE_WQ_DEPTH = 8;
  localparam int FINE_MSG_DEPTH_LOG2 = 2;
  localparam int FINE_DONE_AGE = 4;
  localparam int FINE_DONE_LAG = 48;
  localparam int FINE_RSP_LATENCY = 2;

  typedef logic [FINE_SEL_W-1:0] fine_sel_t;
  typedef logic [FINE_TAPS-1:0] fine_taps_t;
  typedef logic [FINE_PHASE_W-1:0] fine_phase_t;
  typedef logic [FINE_COUNT_W-1:0] fine_count_t;
  typedef logic [FINE_CYCLE_W-1:0] fine_cycle_t;
  typedef logic [FINE_TIME_W-1:0] fine_time_t;
  typedef logic [FINE_STAMP_W-1:0] fine_stamp_t;
  typedef logic [FINE_REGS-1:0] fine_regmask_t;

  localparam fine_stamp_t FINE_NO_STAMP = 12'h800;

  // Column message, gr_colmgr to gr_fine, one per bunch
  typedef struct packed {
    ts_t  ts;
    col_t col;
    logic valid;
  } fine_msg_t;

  localparam int FINE_MSG_W = $bits(fine_msg_t);

  // Decoded register read, gr_fine_read to gr_fine_hist
  typedef enum logic [1:0] {
    FINE_RD_HIT    = 2'd0,
    FINE_RD_REF    = 2'd1,
    FINE_RD_MARKER = 2'd2
  } fine_rd_kind_e;

  typedef struct packed {
    fine_rd_kind_e kind;
    ch_t ch;
    ts_t ts;
    fine_time_t time_ext;
  } fine_read_t;

  // History entry of one bunch
  typedef struct packed {
    ts_t ts;
    logic ref_valid;
    fine_time_t t_ref;
    logic msg_valid;
    logic col_valid;
    col_t col;
  } fine_bunch_t;

  // Head of the hit queue with the bunches it can belong to
  typedef struct packed {
    logic marker;
    ts_t ts;
    ch_t ch;
    fine_time_t time_ext;
  } fine_hit_t;

  typedef struct packed {
    fine_bunch_t prev;
    fine_bunch_t main;
    fine_bunch_t next;
  } fine_cand_t;

  // Stamp write, placement to the store
  typedef struct packed {
    ts_t ts;
    col_t col;
    ch_t ch;
    fine_stamp_t stamp;
  } fine_wr_t;

  // Stamp read by the conversion drain
  typedef struct packed {
    col_t col;
    ch_t  ch;
  } fine_rd_req_t;

  typedef struct packed {
    logic valid;
    fine_stamp_t stamp;
  } fine_rd_rsp_t;

  // Lowest set bit of a vector of one bit per channel, as a balanced tree
  function automatic logic [CH_W:0] fine_lowest_set(logic [CH_MAX-1:0] request);
    logic [CH_MAX-1:0] found;
    ch_t index[CH_MAX];
    for (int leaf = 0; leaf < CH_MAX; leaf++) begin
      found[leaf] = request[leaf];
      index[leaf] = ch_t'(leaf);
    end
    for (int width = CH_MAX / 2; width >= 1; width = width / 2) begin
      for (int node = 0; node < width; node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Fine counts, each a pulse of at most one per core cycle
  localparam int FCNT_BAD_TAPS = 0;
  localparam int FCNT_NO_STAMP = 1;
  localparam int FCNT_NO_BUNCH = 2;
  localparam int FCNT_LOCK_LOSS = 3;
  localparam int FCNT_COUNT = 4;

  // Readback signatures
  localparam int SIG_W = 32;
  localparam logic [SIG_W-1:0] SIG_POLY = 32'hEDB8_8320;
  localparam logic [SIG_W-1:0] SIG_INIT = 32'hFFFF_FFFF;
  localparam int SIG_PASSES_W = 8;
  localparam int REG_IMAGE_BYTES = 40;
  localparam int PED_ENTRY_W = 64;
  localparam int PED_INDEX_W = 7;
  localparam int TP_SCAN_INDEX_W = 7;
  localparam int TP_SCAN_W = 16;
  localparam int TP_SCAN_WORDS = CONT_CHANNELS + 4;
  localparam int SEU_COUNT_W = 16;

  typedef logic [SIG_W-1:0] sig_t;

  // Table-signature message, core to bunch: a covered write or a result
  typedef struct packed {
    logic write;
    logic epoch;
    sig_t signature;
  } tab_msg_t;

  // Next value of a zlib CRC-32 after one byte
  function automatic sig_t sig_byte(sig_t state, logic [7:0] data);
    sig_t next;
    next = state ^ sig_t'(data);
    for (int step = 0; step < 8; step++) begin
      next = next[0] ? ((next >> 1) ^ SIG_POLY) : (next >> 1);
    end
    return next;
  endfunction

  // Register image, byte 0 first
  typedef logic [REG_IMAGE_BYTES-1:0][7:0] reg_image_t;

endpackage
