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
