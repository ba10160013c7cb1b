// Train-build testbench helpers

package tb_train_pkg;

  localparam int CHANNELS = 36;
  localparam int COLUMNS = 16;
  localparam int CHIPS = 4;
  localparam int CODE_BITS = 12;
  localparam realtime BUNCH_PERIOD = 200.0ns;
  localparam int TOKEN_BUNCHES = 4;
  localparam int MAX_WORDS = 1 + COLUMNS * (1 + 2 * CHANNELS);

  // Chain record fields
  localparam int HEADER_BITS = 16;
  localparam int WORD_BITS = 16;
  localparam int EOE_BITS = 32;
  localparam logic [2:0] HEADER_MARKER = 3'b101;

  // End-of-event fields, most significant first
  localparam int EOE_FIELDS = 9;
  localparam string EOE_FIELD_NAMES[EOE_FIELDS] = '{
      "marker",
      "conversion fault",
      "stale pedestal",
      "truncated",
      "no map",
      "soft reset",
      "saturated",
      "hit count",
      "train number"
  };
  localparam int EOE_FIELD_HIGH[EOE_FIELDS] = '{31, 29, 28, 27, 26, 25, 24, 23, 13};
  localparam int EOE_FIELD_LOW[EOE_FIELDS] = '{30, 29, 28, 27, 26, 25, 24, 14, 0};

  // Outputs checked against the model's pins.txt, in its order
  localparam int PIN_COUNT = 5;
  localparam int PIN_SLACK = 2;
  localparam string PIN_NAMES[PIN_COUNT] = '{"pwr_analog", "pwr_adc", "pwr_link", "chip_sat", "busy"};
  localparam int LEVEL_UNKNOWN = 2;

  typedef struct {
    int bunch;
    int level;
  } pin_level_t;

  // Targets of the upset lines: the register file in its field order, then GAIN_CTRL and the shadows
  localparam int REG_FIELDS = 25;
  localparam int GAIN_TARGET = REG_FIELDS;
  localparam int BX_SHADOW = REG_FIELDS + 1;
  localparam int CORE_SHADOW = REG_FIELDS + 2;
  localparam int CTRL_APPLIED = REG_FIELDS + 3;
  localparam int UPSET_TARGETS = REG_FIELDS + 4;
  localparam int COPIES = 3;
  localparam string UPSET_TARGET_NAMES[UPSET_TARGETS] = '{
      "CTRL",
      "LATENCY",
      "WINDOW",
      "DEPTH",
      "TRIG_CTRL",
      "BC0_OFFSET",
      "RATE_WINDOW",
      "RATE_LIMIT",
      "AQ_HIGH_WATER",
      "UPLINK_GAP",
      "CH_MASK",
      "RESOLUTION",
      "RAMP_RESET",
      "RAMP_SETTLE",
      "PED_CTRL",
      "TRUNC_LIMIT",
      "DERAND_HW",
      "FE_SETTLE",
      "ADC_SETTLE",
      "HOLD_LIMIT",
      "IND_ADDR",
      "IND_DATA",
      "CRC_CTRL",
      "REG_CRC_REF",
      "TAB_CRC_REF",
      "GAIN_CTRL",
      "BX_SHADOW",
      "CORE_SHADOW",
      "CTRL_APPLIED"
  };

  // Counters of the readback feature, in the order of the configuration unit's counter list from its index
  localparam int SIG_COUNTERS = 5;
  localparam int SIG_COUNTER_FIRST = 21;
  localparam string SIG_COUNTER_NAMES[SIG_COUNTERS] = '{
      "CNT_SEU_REG",
      "CNT_SEU_SHADOW",
      "CNT_SHADOW_ERR",
      "CNT_REG_CRC_ERR",
      "CNT_TAB_CRC_ERR"
  };

  // A pass count read, expected within low to low + span modulo 256
  typedef struct {
    int chip;
    int start;
    logic [7:0] address;
    int low;
    int span;
  } count_range_t;

  function automatic int upset_target(string name);
    foreach (UPSET_TARGET_NAMES[target]) if (UPSET_TARGET_NAMES[target] == name) return target;
    return -1;
  endfunction

  function automatic int sig_counter(string name);
    foreach (SIG_COUNTER_NAMES[counter]) if (SIG_COUNTER_NAMES[counter] == name) return counter;
    return -1;
  endfunction

  // One expected chain record, map words after the header
  typedef struct {
    int chip;
    int words;
    int cut_low;
    int cut_high;
    int resolution;
    logic [15:0] header;
    logic [31:0] eoe;
    logic [15:0] map[$];
  } record_t;

endpackage
