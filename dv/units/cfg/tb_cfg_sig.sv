  // Readback signatures and upset counters

  // ---------------------------------------------------------------------------
  // Register image and CRC-32

  localparam int SIG_IMAGE_BYTES = 40;
  localparam int SIG_COUNTERS = 5;
  localparam int SIG_SEU_DELAY = 3;
  localparam int SIG_PASS = SIG_IMAGE_BYTES;
  localparam logic [31:0] SIG_CRC_POLY = 32'hEDB8_8320;
  localparam logic [31:0] SIG_CRC_INIT = 32'hFFFF_FFFF;

  // Bunch clocks from an SCL fall at the master to the target's fetch, and
  // from a STOP to the edge that ends the transaction (where o_tab_epoch
  // toggles after a reference write)
  localparam int SIG_EDGE_DELAY = TRAIN ? 4 : 5;
  localparam int SIG_STOP_DELAY = TRAIN ? 6 : 8;

  // zlib.crc32 of the reset image of each build
  localparam logic [31:0] SIG_RESET_CRC = TRAIN ? 32'hAAF2_DD98 : 32'h6930_BF8E;

  localparam logic [7:0] SIG_IMAGE_ADDR[SIG_IMAGE_BYTES] = '{
      8'h02, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08, 8'h09, 8'h0A, 8'h0B, 8'h0C,
      8'h0D, 8'h0E, 8'h0F, 8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15, 8'h16,
      8'h17, 8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27, 8'h28,
      8'h29, 8'h2A, 8'h2B, 8'h2C, 8'h2D, 8'h2E, 8'h2F, 8'h3C, 8'h3E, 8'h3F
  };

  localparam int SIG_COUNTER_SEU_REG = 0;
  localparam int SIG_COUNTER_SEU_SHADOW = 1;
  localparam int SIG_COUNTER_SHADOW_ERR = 2;
  localparam int SIG_COUNTER_REG_CRC_ERR = 3;
  localparam int SIG_COUNTER_TAB_CRC_ERR = 4;
  localparam string SIG_COUNTER_NAME[SIG_COUNTERS] = '{
      "CNT_SEU_REG", "CNT_SEU_SHADOW", "CNT_SHADOW_ERR", "CNT_REG_CRC_ERR", "CNT_TAB_CRC_ERR"
  };

  function automatic logic [31:0] sig_crc_step(logic [31:0] state, logic [7:0] data);
    state ^= 32'(data);
    for (int step = 0; step < 8; step++) state = state[0] ? (state >> 1) ^ SIG_CRC_POLY : state >> 1;
    return state;
  endfunction

  function automatic logic [31:0] sig_crc32(logic [7:0] bytes[$]);
    logic [31:0] state;
    state = SIG_CRC_INIT;
    foreach (bytes[index]) state = sig_crc_step(state, bytes[index]);
    return ~state;
  endfunction

  function automatic bit sig_is_image(logic [7:0] addr);
    foreach (SIG_IMAGE_ADDR[index]) if (SIG_IMAGE_ADDR[index] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Registers taken at a phase boundary, shadow or config
  function automatic bit sig_is_shadowed(logic [7:0] addr);
    return (addr >= 8'h04 && addr <= 8'h07) || (addr >= 8'h0A && addr <= 8'h0E) || (addr >= 8'h10 && addr <= 8'h17) ||
        (addr >= 8'h20 && addr <= 8'h2F) || addr == 8'h3C || addr == 8'h3E || addr == 8'h3F;
  endfunction

  // Image byte: what a read of its address returns
  function automatic logic [7:0] sig_image_byte(int index);
    return plain_byte(SIG_IMAGE_ADDR[index]);
  endfunction

  function automatic logic [31:0] sig_image_crc();
    logic [7:0] bytes[$];
    for (int index = 0; index < SIG_IMAGE_BYTES; index++) bytes.push_back(sig_image_byte(index));
    return sig_crc32(bytes);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus monitor on the master's side of the bus

  typedef enum int {
    SIG_EV_DATA,
    SIG_EV_STOP
  } sig_event_e;

  typedef struct {
    longint due;
    sig_event_e kind;
    logic [7:0] addr;
    logic [7:0] data;
  } sig_event_t;

  typedef enum int {
    SIG_BUS_IDLE,
    SIG_BUS_ADDRESS,
    SIG_BUS_REGISTER,
    SIG_BUS_WRITE,
    SIG_BUS_READ,
    SIG_BUS_OTHER
  } sig_bus_e;

  sig_event_t sig_events[$];

  // Written byte waiting for the target's ACK, the edge that stores it
  sig_event_t sig_byte;
  bit sig_byte_waiting = 1'b0;
  logic sig_oe_before = 1'b0;
  sig_bus_e sig_bus = SIG_BUS_IDLE;
  int sig_bits = 0;
  logic [7:0] sig_shift = '0;
  logic [7:0] sig_pointer = '0;

  // DUT cycles of the data-byte ACKs since the last START after a STOP, and of the last STOP
  longint sig_acks[$];
  longint sig_stop_cycle = 0;

  always @(negedge sda_bus) begin
    if (master_scl === 1'b1 && rst_n) begin
      if (sig_bus == SIG_BUS_IDLE) sig_acks = {};
      sig_bus  = SIG_BUS_ADDRESS;
      sig_bits = 0;
    end
  end

  always @(posedge sda_bus) begin
    if (master_scl === 1'b1 && sig_bus != SIG_BUS_IDLE) begin
      sig_bus = SIG_BUS_IDLE;
      sig_events.push_back('{due: cycle_at($realtime) + SIG_STOP_DELAY, kind: SIG_EV_STOP, addr: '0, data: '0});
    end
  end

  always @(posedge master_scl) begin
    if (sig_bus != SIG_BUS_IDLE) begin
      if (sig_bits < 8) begin
        sig_shift = {sig_shift[6:0], sda_bus === 1'b1};
        sig_bits++;
      end else begin
        sig_bits = 0;
        if (sig_bus == SIG_BUS_ADDRESS) begin
          if (sda_bus === 1'b0 && sig_shift[7:1] == target_address) begin
            sig_bus = sig_shift[0] ? SIG_BUS_READ : SIG_BUS_REGISTER;
          end else begin
            sig_bus = SIG_BUS_OTHER;
          end
        end else if (sig_bus == SIG_BUS_REGISTER) begin
          sig_bus = SIG_BUS_WRITE;
        end
      end
    end
  end

  // The target takes a written byte at the SCL fall that ends its eighth bit
  always @(negedge master_scl) begin
    if (sig_bus != SIG_BUS_IDLE && sig_bits == 8) begin
      case (sig_bus)
        SIG_BUS_REGISTER: sig_pointer = sig_shift;
        SIG_BUS_WRITE: begin
          if (sig_byte_waiting) fail("data byte written with no ACK from the target");
          sig_byte_waiting = 1'b1;
          sig_byte = '{due: 0, kind: SIG_EV_DATA, addr: sig_pointer, data: sig_shift};
          sig_pointer++;
        end
        SIG_BUS_READ: sig_pointer++;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Model of the walker, the compares, the status and the counters

  typedef struct {
    bit suspended;
    bit faulty;
    bit has_previous;
    logic [31:0] previous;
    longint resumed;
  } sig_compare_t;

  int sig_walk_index = 0;
  logic [31:0] sig_walk_state = SIG_CRC_INIT;
  longint sig_walk_start = 0;
  bit sig_walk_held = 1'b0;
  logic [7:0] sig_reg_passes = '0;
  logic [31:0] sig_reg_crc = '0;
  logic [7:0] sig_tab_passes = '0;
  logic [31:0] sig_tab_crc = '0;
  logic [2:0] sig_status = '0;
  logic [1:0] sig_crc_ctrl = '0;
  bit sig_epoch = 1'b0;
  longint sig_epoch_changed = 0;
  sig_compare_t sig_reg_compare;
  sig_compare_t sig_tab_compare;

  // Inputs as the DUT took them at the edge
  bit sig_edge_rst_n = 1'b0;
  bit sig_edge_msg_valid = 1'b0;
  tab_msg_t sig_edge_msg;

  // Transaction in progress, as the target sees it
  bit sig_txn_reg_ref = 1'b0;
  bit sig_txn_tab_ref = 1'b0;
  bit sig_txn_ctrl = 1'b0;
  logic [1:0] sig_txn_ctrl_value = '0;

  // Shadow difference made by the tests, and the window of a shadow write
  bit sig_shadow_diff = 1'b0;
  bit sig_shadow_window = 1'b0;
  bit sig_shadow_active = 1'b0;

  // Counter steps of this edge, and upset counts on their way
  longint unsigned sig_steps[SIG_COUNTERS];
  bit sig_seu_pending[8][2];
  int sig_seu_upsets[2] = '{0, 0};
  longint unsigned sig_deposit[SIG_COUNTERS];

  bit sig_trace = 1'b0;
  initial sig_trace = $test$plusargs("sig_trace");

  // Cover counts
  int sig_passes_seen = 0;
  int sig_declared = 0;
  int sig_epoch_toggles = 0;
  int sig_discards = 0;
  int sig_old_epoch_results = 0;

  // Cover counts of what the reads and ports showed, each after its checks passed
  int sig_reg_faults_read = 0;
  int sig_tab_faults_read = 0;
  int sig_shadow_faults_read = 0;
  int sig_reg_single_bad = 0;
  int sig_tab_single_bad = 0;
  int sig_reg_discards_seen = 0;
  int sig_reg_resumes = 0;
  int sig_tab_resumes = 0;
  int sig_tab_stale_results = 0;
  int sig_saturated_reads[SIG_COUNTERS] = '{default: 0};
  int sig_resets_mid_pass = 0;
  localparam string SIG_SATURATION_COVER[SIG_COUNTERS] = '{
      "sig_sat_seu_reg", "sig_sat_seu_shadow", "sig_sat_shadow_err", "sig_sat_reg_crc_err", "sig_sat_tab_crc_err"
  };

  // Counter events of the model since the start, deposits left out
  longint unsigned sig_event_count[SIG_COUNTERS] = '{default: 0};

  // Changes of o_tab_epoch while out of reset
  int sig_epoch_edges = 0;

  // Edge of the latest count the model made, for each counter, and whether
  // counts the model leaves to a later deposit may come now
  longint sig_model_counted[SIG_COUNTERS] = '{default: -1};
  bit sig_counts_unmodelled = 1'b0;

  function automatic void sig_reset_model();
    sig_walk_index = 0;
    sig_walk_state = SIG_CRC_INIT;
    sig_walk_held = 1'b0;
    sig_reg_passes = '0;
    sig_reg_crc = '0;
    sig_tab_passes = '0;
    sig_tab_crc = '0;
    sig_status = '0;
    sig_crc_ctrl = '0;
    sig_epoch = 1'b0;
    sig_reg_compare = '{default: 0};
    sig_tab_compare = '{default: 0};
    sig_txn_reg_ref = 1'b0;
    sig_txn_tab_ref = 1'b0;
    sig_txn_ctrl = 1'b0;
    sig_shadow_diff = 1'b0;
    sig_shadow_window = 1'b0;
    sig_shadow_active = 1'b0;
    sig_events = {};
    sig_bus = SIG_BUS_IDLE;
    foreach (sig_seu_pending[slot]) sig_seu_pending[slot] = '{1'b0, 1'b0};
  endfunction

  function automatic void sig_resume(ref sig_compare_t state);
    state.suspended = 1'b0;
    state.faulty = 1'b0;
    state.has_previous = 1'b0;
    state.resumed = cycle;
  endfunction

  // Compare one pass; a fault needs two equal passes in a row off the reference
  function automatic void sig_compare(ref sig_compare_t state, input logic [31:0] value, input logic [31:0] reference,
                                      input int status_bit, input int counter);
    if (state.has_previous && value == state.previous && value != reference) begin
      sig_status[status_bit] = 1'b1;
      sig_declared++;
      if (!state.faulty) begin
        sig_steps[counter]++;
        $display("[%0t] model: %s counts, 0x%08h against the reference 0x%08h", $realtime, SIG_COUNTER_NAME[counter],
                 value, reference);
      end
      state.faulty = 1'b1;
    end else if (value == reference) begin
      state.faulty = 1'b0;
    end
    state.previous = value;
    state.has_previous = 1'b1;
  endfunction

  function automatic logic [31:0] sig_field32(logic [7:0] addr);
    return {rw_model[addr+3], rw_model[addr+2], rw_model[addr+1], rw_model[addr]};
  endfunction

  function automatic void sig_take_event(sig_event_t event_taken);
    logic [7:0] addr;
    addr = event_taken.addr;
    if (event_taken.kind == SIG_EV_DATA) begin
      sig_acks.push_back(cycle);
      if (sig_trace) $display("[%0d] model: byte 0x%02h to 0x%02h, walker at byte %0d, %0d passes", cycle,
                              event_taken.data, addr, sig_walk_index, sig_reg_passes);
      if (sig_is_image(addr)) begin
        sig_walk_index = 0;
        sig_walk_state = SIG_CRC_INIT;
        sig_walk_held = 1'b1;
        sig_reg_compare.suspended = 1'b1;
        sig_discards++;
      end
      if (sig_is_shadowed(addr)) sig_shadow_window = 1'b1;
      // A reference part way through its write is never compared
      if (addr >= GR_REG_REG_CRC_REF && addr < GR_REG_REG_CRC_REF + 4) begin
        sig_txn_reg_ref = 1'b1;
        sig_reg_compare.suspended = 1'b1;
      end
      if (addr >= GR_REG_TAB_CRC_REF && addr < GR_REG_TAB_CRC_REF + 4) begin
        sig_txn_tab_ref = 1'b1;
        sig_tab_compare.suspended = 1'b1;
      end
      if (addr == GR_REG_CRC_CTRL) begin
        sig_txn_ctrl = 1'b1;
        sig_txn_ctrl_value = event_taken.data[1:0];
      end
      if (addr == GR_REG_CRC_STATUS) sig_status &= ~event_taken.data[2:0];
    end else begin
      logic [1:0] control;
      if (sig_trace) begin
        string image;
        image = "";
        for (int index = 0; index < SIG_IMAGE_BYTES; index++) image = {image, $sformatf("%02h", sig_image_byte(index))};
        $display("[%0d] model: STOP, walker %sheld, %0d passes, image %s crc %08h", cycle, sig_walk_held ? "" : "not ",
                 sig_reg_passes, image, sig_image_crc());
      end
      sig_stop_cycle = cycle;
      sig_walk_held = 1'b0;
      control = sig_txn_ctrl ? sig_txn_ctrl_value : sig_crc_ctrl;
      if (sig_txn_reg_ref || (control[CRC_CTRL_REG_CHECK] && !sig_crc_ctrl[CRC_CTRL_REG_CHECK])) begin
        sig_resume(sig_reg_compare);
      end
      if (sig_txn_tab_ref || (control[CRC_CTRL_TAB_CHECK] && !sig_crc_ctrl[CRC_CTRL_TAB_CHECK])) begin
        sig_resume(sig_tab_compare);
        sig_epoch = !sig_epoch;
        sig_epoch_changed = cycle;
        sig_epoch_toggles++;
      end
      if (!control[CRC_CTRL_REG_CHECK]) sig_reg_compare.faulty = 1'b0;
      if (!control[CRC_CTRL_TAB_CHECK]) sig_tab_compare.faulty = 1'b0;
      sig_crc_ctrl = control;
      sig_txn_reg_ref = 1'b0;
      sig_txn_tab_ref = 1'b0;
      sig_txn_ctrl = 1'b0;
    end
  endfunction

  function automatic void sig_walk();
    if (sig_walk_held) return;
    if (sig_walk_index == 0) sig_walk_start = cycle;
    sig_walk_state = sig_crc_step(sig_walk_state, sig_image_byte(sig_walk_index));
    if (sig_walk_index < SIG_IMAGE_BYTES - 1) begin
      sig_walk_index++;
      return;
    end
    sig_reg_crc = ~sig_walk_state;
    sig_reg_passes++;
    sig_passes_seen++;
    if (sig_crc_ctrl[CRC_CTRL_REG_CHECK] && !sig_reg_compare.suspended && sig_walk_start > sig_reg_compare.resumed) begin
      sig_compare(sig_reg_compare, sig_reg_crc, sig_field32(GR_REG_REG_CRC_REF), CRC_STATUS_REG_CRC_ERR,
                  SIG_COUNTER_REG_CRC_ERR);
    end
    sig_walk_index = 0;
    sig_walk_state = SIG_CRC_INIT;
  endfunction

  function automatic void sig_take_message();
    if (sig_edge_msg.write) begin
      sig_tab_compare.suspended = 1'b1;
      return;
    end
    sig_tab_crc = sig_edge_msg.signature;
    sig_tab_passes++;
    if (sig_crc_ctrl[CRC_CTRL_TAB_CHECK] && !sig_tab_compare.suspended) begin
      if (sig_edge_msg.epoch == sig_epoch) begin
        sig_compare(sig_tab_compare, sig_tab_crc, sig_field32(GR_REG_TAB_CRC_REF), CRC_STATUS_TAB_CRC_ERR,
                    SIG_COUNTER_TAB_CRC_ERR);
      end else begin
        sig_old_epoch_results++;
      end
    end
  endfunction

  // Push the counter steps of the edge modelled at the last falling edge, in the order of the map
  function automatic void sig_push_steps();
    sig_edge_rst_n = rst_n;
    sig_edge_msg_valid = tab_msg_valid;
    sig_edge_msg = tab_msg;
    foreach (sig_steps[counter]) step.push_back(sig_steps[counter]);
    foreach (sig_steps[counter]) sig_steps[counter] = 0;
  endfunction

  // Model the edge just taken, at the falling edge that follows it, once
  // the DUT's outputs show what it did there (the ACK on SDA among them)
  always @(negedge clk) sig_model_edge();

  function automatic void sig_model_edge();
    bit active;
    longint unsigned base[SIG_COUNTERS];
    foreach (sig_steps[counter]) sig_steps[counter] += sig_deposit[counter];
    foreach (sig_deposit[counter]) sig_deposit[counter] = 0;
    base = sig_steps;
    if (!sig_edge_rst_n) begin
      sig_reset_model();
      sig_byte_waiting = 1'b0;
    end else begin
      if (sda_oe === 1'b1 && sig_oe_before !== 1'b1 && sig_byte_waiting) begin
        sig_byte_waiting = 1'b0;
        sig_take_event(sig_byte);
      end
      while (sig_events.size() > 0 && sig_events[0].due <= cycle) sig_take_event(sig_events.pop_front());
      sig_walk();
      if (sig_edge_msg_valid) sig_take_message();
      if (cfg_load) begin
        sig_shadow_window = 1'b0;
        sig_shadow_diff = 1'b0;
      end
      active = sig_shadow_diff && !sig_shadow_window;
      if (active) sig_status[CRC_STATUS_SHADOW_ERR] = 1'b1;
      if (active && !sig_shadow_active) sig_steps[SIG_COUNTER_SHADOW_ERR]++;
      sig_shadow_active = active;
      for (int group = 0; group < 2; group++) begin
        if (sig_seu_pending[cycle%8][group]) sig_steps[group]++;
      end
    end
    for (int group = 0; group < 2; group++) sig_seu_pending[cycle%8][group] = 1'b0;
    foreach (sig_event_count[counter]) begin
      sig_event_count[counter] += sig_steps[counter] - base[counter];
      if (sig_steps[counter] > base[counter]) sig_model_counted[counter] = cycle;
    end
    sig_check_count_edges();
    sig_oe_before = sda_oe;
  endfunction

  int sig_slot_status = -1;
  int sig_slot_reg_crc;
  int sig_slot_reg_passes;
  int sig_slot_tab_passes;
  int sig_slot_tab_crc;

  function automatic void sig_record_history();
    if (sig_slot_status < 0) begin
      sig_slot_status = latched_slot[find("CRC_STATUS")];
      sig_slot_reg_crc = latched_slot[find("REG_CRC")];
      sig_slot_reg_passes = latched_slot[find("REG_CRC_PASSES")];
      sig_slot_tab_passes = latched_slot[find("TAB_CRC_PASSES")];
      sig_slot_tab_crc = latched_slot[find("TAB_CRC")];
    end
    history[sig_slot_status][cycle%RING] = 64'(sig_status);
    history[sig_slot_reg_crc][cycle%RING] = 64'(sig_reg_crc);
    history[sig_slot_reg_passes][cycle%RING] = 64'(sig_reg_passes);
    history[sig_slot_tab_passes][cycle%RING] = 64'(sig_tab_passes);
    history[sig_slot_tab_crc][cycle%RING] = 64'(sig_tab_crc);
  endfunction

  // The restart level follows the model within the bus delay
  always @(posedge clk) begin
    if (rst_n && cycle - sig_epoch_changed > LIMIT) begin
      if (!checked(tab_epoch === sig_epoch)) fail($sformatf("o_tab_epoch %b, expected %b", tab_epoch, sig_epoch));
    end
  end

  // ---------------------------------------------------------------------------
  // Upsets of the triplicated registers the field list leaves out

  localparam int SIG_EXTRA = 6;
  localparam int SIG_TP_FIELD = 0;
  localparam int SIG_TP_SHADOW = 1;
  localparam int SIG_FINE_FIELD = 2;
  localparam int SIG_CRC_CTRL_FIELD = 3;
  localparam int SIG_REG_REF_FIELD = 4;
  localparam int SIG_TAB_REF_FIELD = 5;
  localparam string SIG_EXTRA_NAME[SIG_EXTRA] = '{
      "TP_CTRL", "TP_CTRL shadow", "FINE_CTRL", "CRC_CTRL", "REG_CRC_REF", "TAB_CRC_REF"
  };
  localparam int SIG_EXTRA_GROUP[SIG_EXTRA] = '{0, 1, 0, 0, 0, 0};

  event sig_upset_go;
  int sig_upset_target;
  int sig_upset_copy;
  int sig_upset_bit;
  logic [255:0] sig_copy_view[SIG_EXTRA][COPIES];
  int sig_copy_width[SIG_EXTRA];

`define SIG_UPSET_TARGET(TARGET, PATH) \
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy \
    assign sig_copy_view[TARGET][copy] = 256'(PATH.g_copy[copy].u_copy.copy_r); \
    always @(sig_upset_go) begin \
      if (sig_upset_target == TARGET && sig_upset_copy == copy) begin \
        logic [255:0] value; \
        value = sig_copy_view[TARGET][copy]; \
        value[sig_upset_bit] = !value[sig_upset_bit]; \
        force PATH.g_copy[copy].u_copy.copy_r = value; \
        #1; \
        release PATH.g_copy[copy].u_copy.copy_r; \
      end \
    end \
  end \
  initial sig_copy_width[TARGET] = $bits(PATH.g_copy[0].u_copy.copy_r);

  if (!TRAIN) begin : g_sig_tp_field
    `SIG_UPSET_TARGET(SIG_TP_FIELD, u_dut.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_field)
  end
  if (!TRAIN) begin : g_sig_tp_shadow
    `SIG_UPSET_TARGET(SIG_TP_SHADOW, u_dut.u_regs.u_tp_ctrl.g_tp_ctrl.u_tp_shadow)
  end
  if (!TRAIN) begin : g_sig_fine_field
    `SIG_UPSET_TARGET(SIG_FINE_FIELD, u_dut.u_regs.g_fine_ctrl.u_fine_field)
  end
  if (1) begin : g_sig_crc_ctrl
    `SIG_UPSET_TARGET(SIG_CRC_CTRL_FIELD, u_dut.u_regs.g_field[FIELDS].u_field)
  end
  if (1) begin : g_sig_reg_ref
    `SIG_UPSET_TARGET(SIG_REG_REF_FIELD, u_dut.u_regs.g_field[FIELDS+1].u_field)
  end
  if (1) begin : g_sig_tab_ref
    `SIG_UPSET_TARGET(SIG_TAB_REF_FIELD, u_dut.u_regs.g_field[FIELDS+2].u_field)
  end

`undef SIG_UPSET_TARGET

  // Note the group of every upset; each group counts once per bunch clock
  bit sig_seu_untracked = 1'b0;

  function automatic void sig_note_upset(int group);
    if (!rst_n || sig_seu_untracked) return;
    sig_seu_pending[(cycle+SIG_SEU_DELAY)%8][group] = 1'b1;
    sig_seu_upsets[group]++;
  endfunction

  always @(upset_go) sig_note_upset((upset_target < FIELDS || upset_target == GAIN_FIELD) ? 0 : 1);
  always @(sig_upset_go) sig_note_upset(SIG_EXTRA_GROUP[sig_upset_target]);

  // A single upset never moves the restart level
  always @(tab_epoch) begin
    if (rst_n && test_name == "upset") fail("o_tab_epoch changed by a single upset");
    if (rst_n) sig_epoch_edges++;
  end

  // ---------------------------------------------------------------------------
  // Bus helpers

  // Read with the env's checks, returning the cycle at which each byte was fetched
  task automatic sig_read(logic [7:0] register, int count, output logic [7:0] data[$], output longint fetch[$]);
    bit ok;
    realtime window_start[$];
    realtime window_end[$];
    u_master.read_regs(target_address, register, count, data, ok, window_start, window_end);
    check(ok && data.size() == count, $sformatf("read at 0x%02h not acknowledged", register));
    if (ok) check_read(register, data, window_start, window_end);
    fetch = {};
    foreach (window_start[index]) fetch.push_back(cycle_at(window_start[index]) + SIG_EDGE_DELAY);
  endtask

  function automatic logic [31:0] sig_word(logic [7:0] data[$], int first, int count);
    logic [31:0] value;
    value = '0;
    for (int part = 0; part < count; part++) value[8*part+:8] = data[first+part];
    return value;
  endfunction

  // Inside an open transaction: set the address, read with a repeated START, and leave it open
  task automatic sig_read_inside(logic [7:0] register, int count, output logic [7:0] data[$], output longint fetch);
    bit ack;
    logic [7:0] value;
    data = {};
    u_master.repeated_start();
    u_master.write_byte({target_address, 1'b0}, ack);
    check(ack, "address after a repeated START not acknowledged");
    u_master.write_byte(register, ack);
    u_master.repeated_start();
    u_master.write_byte({target_address, 1'b1}, ack);
    check(ack, "read address after a repeated START not acknowledged");
    fetch = cycle_at(u_master.byte_fall8) + SIG_EDGE_DELAY;
    for (int index = 0; index < count; index++) begin
      u_master.read_byte(value, index != count - 1);
      data.push_back(value);
    end
  endtask

  task automatic sig_write32(logic [7:0] register, logic [31:0] value);
    reg_write(register, '{value[7:0], value[15:8], value[23:16], value[31:24]});
  endtask

  // Passes a read may show for a span of cycles, allowing a pass either side
  // for the fetch edges, modulo the wrap of the 8-bit count
  function automatic void sig_check_passes(string what, logic [7:0] first, logic [7:0] last, longint cycles);
    int advanced;
    int expected;
    advanced = int'(8'(last - first));
    expected = int'(cycles / SIG_PASS);
    check(8'(advanced - expected + 1) <= 8'd2,
          $sformatf("%s: REG_CRC_PASSES advanced %0d over %0d bunch clocks, expected %0d", what, advanced, cycles,
                    expected));
  endfunction

  task automatic sig_expect_reg_crc(string what);
    logic [7:0] data[$];
    longint fetch[$];
    sig_read(GR_REG_REG_CRC, 4, data, fetch);
    check(sig_word(data, 0, 4) == sig_image_crc(),
          $sformatf("%s: REG_CRC 0x%08h, zlib CRC-32 of the image 0x%08h", what, sig_word(data, 0, 4),
                    sig_image_crc()));
  endtask

  task automatic sig_read_status(output logic [2:0] status);
    logic [7:0] data[$];
    longint fetch[$];
    sig_read(GR_REG_CRC_STATUS, 1, data, fetch);
    status = data[0][2:0];
    sig_note_status(status);
  endtask

  // Count the fault kinds a checked read of CRC_STATUS showed
  function automatic void sig_note_status(logic [2:0] status);
    if (status[CRC_STATUS_REG_CRC_ERR]) sig_reg_faults_read++;
    if (status[CRC_STATUS_TAB_CRC_ERR]) sig_tab_faults_read++;
    if (status[CRC_STATUS_SHADOW_ERR]) sig_shadow_faults_read++;
  endfunction

  // Wait for the next falling edge, and give the fetch of the first byte that
  // sig_read reads when it starts there
  task automatic sig_plan_fetch(output longint planned);
    realtime fall8;
    @(negedge clk);
    #1;
    fall8 = $realtime + 2.0 * T_HD_STA + T_LOW + T_SU_STA + 26.0 * (T_LOW + T_HIGH);
    planned = cycle_at(fall8) + SIG_EDGE_DELAY;
  endtask

  // Read with the fetch planned by sig_plan_fetch
  task automatic sig_read_planned(logic [7:0] register, int count, longint planned, output logic [7:0] data[$]);
    longint fetch[$];
    sig_read(register, count, data, fetch);
    check(fetch[0] == planned, $sformatf("read at 0x%02h fetched at bunch clock %0d, planned for %0d", register,
                                         fetch[0], planned));
  endtask

  // Wait for the falling edge after the given bunch clock edge
  task automatic sig_wait_until(longint edge_count);
    while (cycle < edge_count) @(negedge clk);
  endtask

  // Wait for a falling edge after which the walker reads the given byte next
  task automatic sig_wait_walker(int index);
    do begin
      @(negedge clk);
      #1;
    end while (sig_walk_held || sig_walk_index != index);
  endtask

  // Counter register of this feature, as the deposits reach it
  function automatic logic [15:0] sig_counter_register(int counter);
    case (counter)
      0: return 16'(u_dut.u_counters.g_counter[21].value_r);
      1: return 16'(u_dut.u_counters.g_counter[22].value_r);
      2: return 16'(u_dut.u_counters.g_counter[23].value_r);
      3: return 16'(u_dut.u_counters.g_counter[24].value_r);
      default: return 16'(u_dut.u_counters.g_counter[25].value_r);
    endcase
  endfunction

  // Every count is made at the edge at which the model makes it. The model
  // takes a shadow difference and a declared fault at the edge of the change,
  // so those counts may come up to two edges later.
  localparam int SIG_COUNT_SLACK[SIG_COUNTERS] = '{0, 0, 2, 2, 2};
  logic [15:0] sig_counts_seen[SIG_COUNTERS];

  function automatic void sig_check_count_edges();
    foreach (sig_counts_seen[counter]) begin
      logic [15:0] value;
      value = sig_counter_register(counter);
      if (rst_n && !sig_counts_unmodelled && 17'(value) == 17'(sig_counts_seen[counter]) + 17'd1) begin
        longint late;
        late = cycle - sig_model_counted[counter];
        if (!checked(sig_model_counted[counter] >= 0 && late >= 0 && late <= SIG_COUNT_SLACK[counter])) begin
          fail($sformatf("%s counted at bunch clock %0d, the model counted at %0d", SIG_COUNTER_NAME[counter],
                         cycle, sig_model_counted[counter]));
        end
      end
      sig_counts_seen[counter] = value;
    end
  endfunction

  task automatic sig_read_counters(output logic [15:0] counts[SIG_COUNTERS]);
    logic [7:0] data[$];
    longint fetch[$];
    sig_read(GR_REG_CNT_SEU_REG, 2 * SIG_COUNTERS, data, fetch);
    foreach (counts[counter]) counts[counter] = {data[2*counter+1], data[2*counter]};
  endtask

  // Send one table message as the crossing does, one bunch clock long
  task automatic sig_message(bit write, bit epoch, logic [31:0] signature);
    @(negedge clk);
    tab_msg_valid = 1'b1;
    tab_msg = '{write: write, epoch: epoch, signature: signature};
    @(negedge clk);
    tab_msg_valid = 1'b0;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Double upsets: two copies of one bit in one bunch clock

  // Flip a bit in two copies of a register in one bunch clock, and in the models
  task automatic sig_double_upset(int target, int bit_index);
    @(negedge clk);
    sig_flip_two_copies(target, bit_index);
    @(posedge clk);
    @(negedge clk);
  endtask

  // Flip a bit in two copies now, 0.1 ns apart
  task automatic sig_flip_two_copies(int target, int bit_index);
    upset_target = target;
    upset_bit = bit_index;
    upset_copy = 0;
    ->upset_go;
    #0.1;
    upset_copy = 1;
    ->upset_go;
    if (target == BX_SHADOW) begin
      bx_expected[bit_index] = !bx_expected[bit_index];
      sig_shadow_diff = 1'b1;
    end else begin
      logic [7:0] addr;
      addr = 8'(map[find(TARGET_NAME[target])].addr + bit_index / 8);
      rw_model[addr][bit_index%8] = !rw_model[addr][bit_index%8];
    end
  endtask

  function automatic int sig_target_index(string name);
    foreach (TARGET_NAME[index]) if (TARGET_NAME[index] == name) return index;
    $fatal(1, "FAIL: no upset target %s", name);
    return -1;
  endfunction

  task automatic sig_register_upset(string name, int bit_index);
    sig_double_upset(sig_target_index(name), bit_index);
  endtask

  // Bit of the bunch shadow that holds bit 0 of the window field
  function automatic int sig_window_bit();
    bx_cfg_t probe;
    probe = '0;
    probe.window = 2'b01;
    for (int index = 0; index < $bits(bx_cfg_t); index++) if (probe[index]) return index;
    return 0;
  endfunction

  task automatic sig_shadow_upset();
    int bit_index;
    bit_index = sig_window_bit();
    sig_double_upset(BX_SHADOW, bit_index);
  endtask

  // Start a read of one register and run an action a number of bunch clocks
  // before the target fetches its first byte, at the fall that ends the read address
  task automatic sig_read_after(logic [7:0] register, int lead, int action, output logic [7:0] value);
    bit ack;
    realtime fall8;
    u_master.start_condition();
    u_master.write_byte({target_address, 1'b0}, ack);
    u_master.write_byte(register, ack);
    u_master.repeated_start();
    fall8 = u_master.last_fall + 8.0 * (T_LOW + T_HIGH);
    fork
      u_master.write_byte({target_address, 1'b1}, ack);
      begin
        #(fall8 - $realtime - lead * PERIOD);
        case (action)
          0: sig_shadow_upset();
          1: sig_register_upset("BC0_OFFSET", 0);
          default: ;
        endcase
      end
    join
    check(ack, "read address not acknowledged");
    u_master.read_byte(value, 1'b0);
    u_master.stop_condition();
  endtask

  // ---------------------------------------------------------------------------
  // Single wrong passes and the time to a declared fault

  localparam int SIG_BC0_BYTE = 5;
  localparam int SIG_FAULT_BOUND = 3 * SIG_PASS;
  localparam int SIG_SHADOW_BOUND = 3;

  // CRC of the image with one BC0_OFFSET bit flipped
  function automatic logic [31:0] sig_image_crc_flipped(int bit_index);
    logic [31:0] value;
    logic [7:0] addr;
    addr = 8'(GR_REG_BC0_OFFSET + bit_index / 8);
    rw_model[addr][bit_index%8] = !rw_model[addr][bit_index%8];
    value = sig_image_crc();
    rw_model[addr][bit_index%8] = !rw_model[addr][bit_index%8];
    return value;
  endfunction

  // One pass reads BC0_OFFSET changed, and REG_CRC is read while it holds
  // that pass. The change lasts 19 bunch clocks around the read of its byte,
  // so exactly one pass sees it even if the model is a few clocks off the walker.
  task automatic sig_single_bad_pass();
    logic [7:0] data[$];
    logic [15:0] count;
    logic [2:0] status;
    logic [31:0] wrong;
    longint planned;
    longint pass_end;
    longint byte_read;
    int errors_before;
    errors_before = errors;
    $display("[%0t] sig_reg_compare: REG_CRC read while it holds the one pass that saw BC0_OFFSET bit 0 off",
             $realtime);
    count = sig_counter_register(SIG_COUNTER_REG_CRC_ERR);
    wrong = sig_image_crc_flipped(0);

    // Start the read so that a pass ends 20 bunch clocks before its fetch
    do begin
      sig_plan_fetch(planned);
      pass_end = cycle + SIG_IMAGE_BYTES - sig_walk_index;
    end while (sig_walk_held || (planned - pass_end) % SIG_PASS != 20);
    byte_read = planned - 20 - (SIG_IMAGE_BYTES - 1 - SIG_BC0_BYTE);
    fork
      sig_read_planned(GR_REG_REG_CRC, 4, planned, data);
      begin
        sig_wait_until(byte_read - 11);
        sig_register_upset("BC0_OFFSET", 0);
        sig_wait_until(byte_read + 8);
        sig_register_upset("BC0_OFFSET", 0);
      end
    join
    check(sig_word(data, 0, 4) == wrong, $sformatf("REG_CRC 0x%08h after the pass that saw the change, expected 0x%08h",
                                                   sig_word(data, 0, 4), wrong));
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after one wrong pass", status));
    check(sig_counter_register(SIG_COUNTER_REG_CRC_ERR) == count, "CNT_REG_CRC_ERR counted one wrong pass");
    if (errors == errors_before && sig_word(data, 0, 4) != sig_field32(GR_REG_REG_CRC_REF)) sig_reg_single_bad++;
  endtask

  // Edges from the fetch that sig_plan_fetch plans to the edge whose values
  // a read returns. It is found with single upsets, which CNT_SEU_REG counts on
  // a register the testbench watches. Every byte of a read is taken the same
  // number of edges after its SCL fall, so the lag holds for CRC_STATUS too.
  int sig_fetch_lag = -1;

  task automatic sig_calibrate_fetch();
    int count_delay;
    longint upset_at;
    logic [15:0] count;
    if (sig_fetch_lag >= 0) return;

    // Time a single upset to its count
    @(negedge clk);
    count = sig_counter_register(SIG_COUNTER_SEU_REG);
    upset_at = cycle;
    sig_single_upset();
    while (sig_counter_register(SIG_COUNTER_SEU_REG) == count && cycle - upset_at <= 8) @(negedge clk);
    count_delay = int'(cycle - upset_at);
    check(count_delay <= SIG_SEU_DELAY, $sformatf("single upset counted %0d bunch clocks later", count_delay));

    // Step the count across the planned fetch until the read changes from the
    // old count to the new one, starting from the lag the bus delay suggests
    begin
      bit seen[int];
      int offset;
      offset = -2;
      while (sig_fetch_lag < 0 && offset >= -6 && offset <= 4) begin
        logic [7:0] data[$];
        longint planned;
        sig_plan_fetch(planned);
        fork
          sig_read_planned(GR_REG_CNT_SEU_REG, 2, planned, data);
          begin
            sig_wait_until(planned - offset - count_delay);
            count = sig_counter_register(SIG_COUNTER_SEU_REG);
            sig_single_upset();
          end
        join
        seen[offset] = {data[1], data[0]} != count;
        if (seen[offset] && seen.exists(offset - 1) && !seen[offset-1]) sig_fetch_lag = 1 - offset;
        else if (!seen[offset] && seen.exists(offset + 1) && seen[offset+1]) sig_fetch_lag = -offset;
        else offset += seen[offset] ? -1 : 1;
      end
    end
    if (sig_fetch_lag < 0) fail("no read returned a count made near its planned fetch");
    $display("[%0t] %s: reads return the values of %0d edges after the planned fetch", $realtime, test_name,
             sig_fetch_lag);
  endtask

  // One copy of UPLINK_GAP bit 0 upset at this falling edge
  task automatic sig_single_upset();
    upset_target = sig_target_index("UPLINK_GAP");
    upset_copy = $urandom_range(0, COPIES - 1);
    upset_bit = 0;
    ->upset_go;
  endtask

  // Time from a double upset of BC0_OFFSET to the count of CNT_REG_CRC_ERR,
  // watched on its register, for upsets at spread walker positions, and to
  // REG_CRC_ERR in reads for the upset just behind the walker. The compare
  // must be matching with the right reference on entry.
  task automatic sig_figure_reg_fault();
    int phases;
    int latency[$];
    int worst;
    int total;
    int status_latency;
    phases = 8;
    sig_calibrate_fetch();
    $display("[%0t] sig_reg_compare: time to the declared fault, %0d walker positions", $realtime, phases);
    for (int phase = 0; phase < phases; phase++) begin
      int first_read;
      longint upset_at;
      logic [15:0] count;
      first_read = (SIG_BC0_BYTE + 1 + phase * 5) % SIG_IMAGE_BYTES;
      sig_wait_walker((first_read + SIG_IMAGE_BYTES - 1) % SIG_IMAGE_BYTES);
      count = sig_counter_register(SIG_COUNTER_REG_CRC_ERR);
      sig_register_upset("BC0_OFFSET", phase % 8);
      upset_at = cycle - 1;
      while (sig_counter_register(SIG_COUNTER_REG_CRC_ERR) == count && cycle - upset_at <= 2 * SIG_FAULT_BOUND) begin
        @(negedge clk);
      end
      latency.push_back(int'(cycle - upset_at));
      $display("[%0t] sig_reg_compare: upset before walker byte %0d, counted %0d bunch clocks later", $realtime,
               first_read, latency[phase]);
      check(sig_counter_register(SIG_COUNTER_REG_CRC_ERR) == count + 16'd1,
            $sformatf("CNT_REG_CRC_ERR not counted within %0d bunch clocks of a double upset", 2 * SIG_FAULT_BOUND));
      sig_register_upset("BC0_OFFSET", phase % 8);
      wait_cycles(2 * SIG_PASS + 2);
    end
    worst = 0;
    total = 0;
    foreach (latency[index]) begin
      if (latency[index] > worst) worst = latency[index];
      total += latency[index];
    end

    // REG_CRC_ERR read just before and at the count, then at the bound
    status_latency = 0;
    for (int edges = latency[0] - 1; edges <= SIG_FAULT_BOUND + 1 && status_latency == 0; edges++) begin
      logic [7:0] data[$];
      longint planned;
      longint upset_at;
      if (edges > latency[0] + 1) edges = SIG_FAULT_BOUND;
      reg_write(GR_REG_CRC_STATUS, '{8'h01});
      do begin
        sig_plan_fetch(planned);
        upset_at = planned - 1 + sig_fetch_lag - edges;
      end while (sig_walk_held || (sig_walk_index + upset_at - cycle) % SIG_PASS != SIG_BC0_BYTE + 1);
      fork
        sig_read_planned(GR_REG_CRC_STATUS, 1, planned, data);
        begin
          sig_wait_until(upset_at - 1);
          sig_register_upset("BC0_OFFSET", 0);
        end
      join
      sig_note_status(data[0][2:0]);
      $display("[%0t] sig_reg_compare: REG_CRC_ERR reads %0d %0d bunch clocks after the upset", $realtime,
               data[0][CRC_STATUS_REG_CRC_ERR], edges);
      if (data[0][CRC_STATUS_REG_CRC_ERR]) status_latency = edges;
      sig_register_upset("BC0_OFFSET", 0);
      wait_cycles(2 * SIG_PASS + 2);
    end
    reg_write(GR_REG_CRC_STATUS, '{8'h01});
    if (status_latency == 0) status_latency = SIG_FAULT_BOUND + 2;
    $display("figure register fault after a double upset: worst %0d, typical %0d bunch clocks over %0d walker positions (CNT_REG_CRC_ERR counts, REG_CRC_ERR reads set %0d after the upset at the worst position, bound %0d)",
             worst, total / phases, phases, status_latency, SIG_FAULT_BOUND);
    check(worst <= SIG_FAULT_BOUND && status_latency <= SIG_FAULT_BOUND,
          $sformatf("register fault %0d bunch clocks (REG_CRC_ERR) and %0d (count) after a double upset, bound %0d",
                    status_latency, worst, SIG_FAULT_BOUND));
  endtask

  // Time from a double upset of a bunch shadow bit to SHADOW_ERR, from
  // CRC_STATUS read for each edge after it in turn, at three points of the period
  task automatic sig_figure_shadow();
    realtime offsets[3];
    int latency[$];
    int worst;
    int total;
    offsets = '{1.0, PERIOD / 2.0 + 1.0, PERIOD - 2.0};
    sig_calibrate_fetch();
    $display("[%0t] sig_shadow: time to SHADOW_ERR, upsets %0.1f, %0.1f and %0.1f ns after a bunch clock edge",
             $realtime, offsets[0], offsets[1], offsets[2]);
    foreach (offsets[phase]) begin
      int found;
      found = 0;
      for (int edges = 1; edges <= SIG_SHADOW_BOUND + 1 && found == 0; edges++) begin
        logic [7:0] data[$];
        longint planned;
        pulse_boundary();
        wait_cycles(4);
        reg_write(GR_REG_CRC_STATUS, '{8'h04});
        sig_plan_fetch(planned);
        fork
          sig_read_planned(GR_REG_CRC_STATUS, 1, planned, data);
          begin
            sig_wait_until(planned - 2 + sig_fetch_lag - edges);
            #(PERIOD / 2.0 + offsets[phase]);
            sig_flip_two_copies(BX_SHADOW, sig_window_bit());
          end
        join
        sig_note_status(data[0][2:0]);
        if (data[0][CRC_STATUS_SHADOW_ERR]) found = edges;
      end
      $display("[%0t] sig_shadow: upset %0.1f ns after an edge, SHADOW_ERR read from %0d bunch clocks on", $realtime,
               offsets[phase], found);
      latency.push_back(found == 0 ? SIG_SHADOW_BOUND + 2 : found);
    end
    pulse_boundary();
    wait_cycles(4);
    reg_write(GR_REG_CRC_STATUS, '{8'h04});
    worst = 0;
    total = 0;
    foreach (latency[index]) begin
      if (latency[index] > worst) worst = latency[index];
      total += latency[index];
    end
    $display("figure shadow check after a double upset: worst %0d, typical %0d bunch clocks to SHADOW_ERR over %0d upset phases (bound %0d)",
             worst, (total + latency.size() / 2) / latency.size(), latency.size(), SIG_SHADOW_BOUND);
    check(worst <= SIG_SHADOW_BOUND, $sformatf("SHADOW_ERR read %0d bunch clocks after a double upset, bound %0d",
                                               worst, SIG_SHADOW_BOUND));
  endtask

  // ---------------------------------------------------------------------------
  // Upset counts in the upset runs

  logic [15:0] sig_upset_counts[2] = '{0, 0};
  int sig_upsets_checked[2] = '{0, 0};

  task automatic sig_check_upset_counts(string name);
    logic [7:0] data[$];
    longint fetch[$];
    wait_cycles(SIG_SEU_DELAY + 2);
    sig_read(GR_REG_CNT_SEU_REG, 4, data, fetch);
    for (int group = 0; group < 2; group++) begin
      logic [15:0] count;
      int upsets;
      count = {data[2*group+1], data[2*group]};
      upsets = sig_seu_upsets[group] - sig_upsets_checked[group];
      check(count - sig_upset_counts[group] == 16'(upsets),
            $sformatf("%s: %s advanced %0d for %0d single upsets", name, SIG_COUNTER_NAME[group],
                      count - sig_upset_counts[group], upsets));
      sig_upset_counts[group] = count;
      sig_upsets_checked[group] = sig_seu_upsets[group];
    end
  endtask

  // Every output a single upset must leave alone
  function automatic logic [1023:0] sig_outputs();
    return 1024'({bx_cfg, core_cfg, direct, tp_ctrl, tab_epoch, sda_oe, req_valid, sreq_bx, sreq_core, cfg_load});
  endfunction

  // Upset every bit of the registers that the field list leaves out, in a copy drawn at random
  task automatic sig_upset_more();
    logic [2:0] status;
    for (int target = 0; target < SIG_EXTRA; target++) begin
      if (sig_copy_width[target] == 0) continue;
      $display("[%0t] upset: %s, %0d bits in each copy", $realtime, SIG_EXTRA_NAME[target], sig_copy_width[target]);
      for (int bit_index = 0; bit_index < sig_copy_width[target]; bit_index++) begin
        logic [1023:0] outputs;
        logic [255:0] voted;
        string where;
        sig_upset_target = target;
        sig_upset_copy = $urandom_range(0, COPIES - 1);
        sig_upset_bit = bit_index;
        where = $sformatf("%s copy %0d bit %0d", SIG_EXTRA_NAME[target], sig_upset_copy, bit_index);
        @(negedge clk);
        voted = sig_copy_view[target][(sig_upset_copy+1)%COPIES];
        outputs = sig_outputs();
        ->sig_upset_go;
        #2;
        check(sig_copy_view[target][sig_upset_copy] != voted && sig_outputs() == outputs,
              $sformatf("%s: upset did not land, or reached an output", where));
        @(posedge clk);
        #1;
        for (int copy = 0; copy < COPIES; copy++) begin
          check(sig_copy_view[target][copy] == voted, $sformatf("%s: not corrected at the next edge", where));
        end
      end
      sig_check_upset_counts(SIG_EXTRA_NAME[target]);
    end
    sig_read_status(status);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // CRC-32 against the check value of the standard, and the reset image
  task automatic sig_test_crc_self();
    logic [7:0] text[$];
    text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    check(sig_crc32(text) == 32'hCBF4_3926, $sformatf("model CRC-32 of \"123456789\" 0x%08h", sig_crc32(text)));
    check(sig_image_crc() == SIG_RESET_CRC, $sformatf("model CRC of the reset image 0x%08h, zlib gives 0x%08h",
                                                     sig_image_crc(), SIG_RESET_CRC));
  endtask

  // Every image register written at random, with every bit set and cleared
  task automatic sig_write_image(int fill);
    logic [7:0] data[$];
    logic [7:0] ranges[4][2] = '{'{8'h04, 8'h17}, '{8'h20, 8'h2F}, '{8'h3C, 8'h3F}, '{8'h02, 8'h02}};
    foreach (ranges[part]) begin
      data = {};
      for (int addr = ranges[part][0]; addr <= ranges[part][1]; addr++) begin
        data.push_back(fill == 0 ? 8'h00 : fill == 1 ? 8'hFF : random_byte());
      end
      reg_write(ranges[part][0], data);
    end
  endtask

  task automatic sig_test_image();
    test_name = "sig_image";
    $display("[%0t] sig_image: REG_CRC of the reset image", $realtime);
    sig_expect_reg_crc("reset image");
    for (int round = 0; round < 6; round++) begin
      $display("[%0t] sig_image: image written %s", $realtime, round == 0 ? "all zero" : round == 1 ? "all ones" :
               "at random");
      sig_write_image(round < 2 ? round : 2);
      sig_expect_reg_crc($sformatf("round %0d", round));
    end
    $display("[%0t] sig_image: one byte changed at a time", $realtime);
    for (int round = 0; round < 6; round++) begin
      int index;
      index = $urandom_range(1, SIG_IMAGE_BYTES - 1);
      reg_write(SIG_IMAGE_ADDR[index], '{random_byte()});
      sig_expect_reg_crc($sformatf("byte %0d", index));
    end
  endtask

  // Pass length over long spans, with and without polling
  task automatic sig_test_passes();
    logic [7:0] data[$];
    logic [7:0] first;
    longint fetch[$];
    longint first_fetch;
    int rounds;
    int passes;
    longint span;
    test_name = "sig_passes";
    rounds = 3;
    passes = 0;
    span = 0;
    for (int round = 0; round < rounds; round++) begin
      int idle;
      idle = $urandom_range(2000, 6000);
      sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
      first = data[0];
      first_fetch = fetch[0];
      $display("[%0t] sig_passes: %0d bunch clocks idle", $realtime, idle);
      wait_cycles(idle);
      sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
      sig_check_passes("idle", first, data[0], fetch[0] - first_fetch);
      passes += int'(8'(data[0] - first));
      span += fetch[0] - first_fetch;
    end

    // Each span may hold one pass end more or less than its length gives, so
    // the length lies between these two bounds
    begin
      real lowest;
      real highest;
      lowest = real'(span) / real'(passes + rounds);
      highest = real'(span) / real'(passes - rounds);
      $display("figure register pass: %0d bunch clocks (%0d passes in %0d bunch clocks, between %0.2f and %0.2f)",
               int'(real'(span) / real'(passes)), passes, span, lowest, highest);
      check(lowest <= real'(SIG_PASS) && highest >= real'(SIG_PASS) && int'(real'(span) / real'(passes)) == SIG_PASS,
            $sformatf("register pass between %0.2f and %0.2f bunch clocks, the specification gives %0d", lowest,
                      highest, SIG_PASS));
    end
  endtask

  // A poll that never leaves a pass without a bus transaction, and one held open by repeated STARTs
  task automatic sig_test_poll();
    logic [7:0] data[$];
    logic [7:0] previous;
    longint fetch[$];
    longint previous_fetch;
    longint start_fetch;
    int total;
    test_name = "sig_poll";
    $display("[%0t] sig_poll: back-to-back reads of REG_CRC_PASSES, %0.0f ns between them", $realtime, T_BUF);
    sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
    previous = data[0];
    previous_fetch = fetch[0];
    start_fetch = fetch[0];
    total = 0;
    for (int poll = 0; poll < 16; poll++) begin
      sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
      sig_check_passes($sformatf("poll %0d", poll), previous, data[0], fetch[0] - previous_fetch);
      total += int'(8'(data[0] - previous));
      previous = data[0];
      previous_fetch = fetch[0];
    end
    check(total >= (fetch[0] - start_fetch) / SIG_PASS - 1,
          $sformatf("passes lost under polling: %0d over %0d bunch clocks", total, fetch[0] - start_fetch));

    $display("[%0t] sig_poll: reads joined by repeated STARTs in one transaction", $realtime);
    u_master.start_condition();
    begin
      bit ack;
      u_master.write_byte({target_address, 1'b0}, ack);
      u_master.write_byte(GR_REG_REG_CRC_PASSES, ack);
    end
    sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, previous_fetch);
    previous = data[0];
    for (int poll = 0; poll < 12; poll++) begin
      longint at;
      sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, at);
      sig_check_passes($sformatf("held poll %0d", poll), previous, data[0], at - previous_fetch);
      previous = data[0];
      previous_fetch = at;
    end
    finish_transaction();
  endtask

  // Which bytes discard the pass in progress, and how long the walker waits
  task automatic sig_test_discard();
    logic [7:0] data[$];
    logic [7:0] start_passes;
    logic [7:0] held_passes;
    logic [31:0] old_crc;
    longint fetch[$];
    longint before_fetch;
    longint at;
    longint stop_at;
    bit ack;
    test_name = "sig_discard";

    for (int round = 0; round < 3; round++) begin
      logic [7:0] value;
      logic [7:0] addr;
      int errors_before;
      errors_before = errors;
      addr = SIG_IMAGE_ADDR[$urandom_range(1, SIG_IMAGE_BYTES - 1)];
      value = random_byte();
      $display("[%0t] sig_discard: write 0x%02h to 0x%02h, then reads after repeated STARTs before the STOP",
               $realtime, value, addr);
      old_crc = sig_image_crc();
      sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
      start_passes = data[0];
      before_fetch = fetch[0];
      u_master.write_regs(target_address, addr, '{value}, ack, 1'b1);
      check(ack, "write not acknowledged");
      wait_cycles(SIG_EDGE_DELAY + 2);
      sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, at);
      held_passes = data[0];
      sig_check_passes("ACK to the first read inside", start_passes, held_passes, sig_acks[0] - before_fetch);
      for (int poll = 0; poll < 3; poll++) begin
        sig_read_inside(poll == 1 ? GR_REG_REG_CRC : GR_REG_REG_CRC_PASSES, poll == 1 ? 4 : 1, data, at);
        if (poll == 1) begin
          check(sig_word(data, 0, 4) == old_crc,
                $sformatf("REG_CRC 0x%08h while the write is open, expected 0x%08h", sig_word(data, 0, 4), old_crc));
        end else begin
          check(data[0] == held_passes, $sformatf("REG_CRC_PASSES moved from %0d to %0d before the STOP", held_passes, data[0]));
        end
      end
      apply_write(addr, '{value});
      finish_transaction();
      stop_at = sig_stop_cycle;
      sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
      sig_check_passes("after the STOP", held_passes, data[0], fetch[0] - stop_at);
      sig_expect_reg_crc("first passes after the STOP");
      if (errors == errors_before) sig_reg_discards_seen++;
    end

    // ACKs one bunch clock before, in and after the last bunch clock of a
    // pass. A first write gives the edges from its START to its ACK.
    begin
      int ack_offset;
      ack_offset = 0;
      for (int trial = -1; trial <= 2; trial++) begin
        longint start_cycle;
        logic [7:0] value;
        value = random_byte();
        do begin
          @(negedge clk);
          #1;
        end while (trial >= 0 && (sig_walk_held || (ack_offset + sig_walk_index - trial + 1 + 2 * SIG_PASS) % SIG_PASS != 0));
        if (trial >= 0) begin
          $display("[%0t] sig_discard: ACK %0d bunch clocks from the end of a pass", $realtime, trial - 1);
        end
        start_cycle = cycle;
        u_master.write_regs(target_address, GR_REG_UPLINK_GAP, '{value}, ack, 1'b1);
        check(ack && sig_acks.size() == 1, "write to UPLINK_GAP not acknowledged");
        if (trial < 0) ack_offset = int'(sig_acks[0] - start_cycle);
        check(sig_acks[0] - start_cycle == ack_offset, $sformatf("ACK %0d bunch clocks after the START, expected %0d",
                                                                sig_acks[0] - start_cycle, ack_offset));
        wait_cycles(SIG_EDGE_DELAY + 2);
        sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, at);
        check(data[0] == sig_reg_passes, $sformatf("REG_CRC_PASSES %0d while the write is open, expected %0d", data[0],
                                                   sig_reg_passes));
        apply_write(GR_REG_UPLINK_GAP, '{value});
        finish_transaction();
      end
    end

    // Other writable and read-only addresses, the feature's own among them
    begin
      logic [7:0] others[$] = '{GR_REG_IND_ADDR, GR_REG_CNT_SEU_SHADOW, GR_REG_CNT_SHADOW_ERR, GR_REG_CRC_STATUS,
                                GR_REG_REG_CRC, GR_REG_REG_CRC_REF, GR_REG_REG_CRC_PASSES, GR_REG_TAB_CRC_REF,
                                GR_REG_STATUS, 8'h1C, 8'hB0};
      foreach (others[index]) begin
        $display("[%0t] sig_discard: two data bytes to 0x%02h, then an address byte into the image", $realtime,
                 others[index]);
        sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
        start_passes = data[0];
        before_fetch = fetch[0];
        data = '{others[index] == GR_REG_CRC_STATUS ? 8'h00 : random_byte(), random_byte()};
        if (others[index] == 8'h1C) data = '{8'h00, 8'h00};
        u_master.write_regs(target_address, others[index], data, ack, 1'b1);
        apply_write(others[index], data);
        sig_read_inside(GR_REG_LATENCY, 2, data, at);
        sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, at);
        sig_check_passes($sformatf("writes to 0x%02h", others[index]), start_passes, data[0], at - before_fetch);
        finish_transaction();
      end
    end
    reg_read(GR_REG_IND_ADDR, 2, data);

    $display("[%0t] sig_discard: a write that runs from an unmapped byte into GAIN_CTRL", $realtime);
    sig_read(GR_REG_REG_CRC_PASSES, 1, data, fetch);
    start_passes = data[0];
    before_fetch = fetch[0];
    data = '{random_byte(), random_byte()};
    u_master.write_regs(target_address, 8'h3D, data, ack, 1'b1);
    apply_write(8'h3D, data);
    sig_read_inside(GR_REG_REG_CRC_PASSES, 1, data, at);
    sig_check_passes("walker held from the GAIN_CTRL byte only", start_passes, data[0], sig_acks[1] - before_fetch);
    finish_transaction();
    sig_expect_reg_crc("after GAIN_CTRL");
  endtask

  // Register compare: single wrong passes, lasting faults, suspension and resumption
  task automatic sig_test_reg_compare();
    logic [2:0] status;
    logic [15:0] counts[SIG_COUNTERS];
    logic [7:0] value;
    test_name = "sig_reg_compare";

    $display("[%0t] sig_reg_compare: REG_CHECK and the reference in one write", $realtime);
    begin
      logic [31:0] reference;
      reference = sig_image_crc();
      reg_write(GR_REG_CRC_CTRL, '{8'h01, 8'h00, random_byte(), random_byte(), random_byte(), random_byte(),
                                   reference[7:0], reference[15:8], reference[23:16], reference[31:24]});
    end
    wait_cycles(4 * SIG_PASS);
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h with the right reference", status));

    for (int round = 0; round < 4; round++) begin
      $display("[%0t] sig_reg_compare: BC0_OFFSET bit %0d off for one pass only", $realtime, round);
      sig_register_upset("BC0_OFFSET", round);
      wait_cycles(SIG_PASS - 1);
      sig_register_upset("BC0_OFFSET", round);
      wait_cycles(3 * SIG_PASS);
    end
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after single wrong passes", status));
    sig_single_bad_pass();
    sig_figure_reg_fault();

    $display("[%0t] sig_reg_compare: BC0_OFFSET bit 0 off, read %0d bunch clocks later", $realtime, 3 * SIG_PASS + 6);
    sig_read_after(GR_REG_CRC_STATUS, 3 * SIG_PASS + 6, 1, value);
    check(value[CRC_STATUS_REG_CRC_ERR], "REG_CRC_ERR not set within three passes of a changed image bit");
    wait_cycles(4 * SIG_PASS);
    sig_read_counters(counts);

    $display("[%0t] sig_reg_compare: the lasting fault sets the status again after a clear", $realtime);
    reg_write(GR_REG_CRC_STATUS, '{8'h01});
    wait_cycles(3 * SIG_PASS);
    sig_read_status(status);
    check(status[CRC_STATUS_REG_CRC_ERR], "REG_CRC_ERR not set again by the lasting fault");
    sig_read_counters(counts);

    $display("[%0t] sig_reg_compare: REG_CHECK written again while set", $realtime);
    begin
      logic [15:0] count;
      count = sig_counter_register(SIG_COUNTER_REG_CRC_ERR);
      reg_write(GR_REG_CRC_CTRL, '{8'h01});
      wait_cycles(3 * SIG_PASS);
      check(sig_counter_register(SIG_COUNTER_REG_CRC_ERR) == count,
            "CNT_REG_CRC_ERR counted the lasting fault again after REG_CHECK was written while set");
    end

    $display("[%0t] sig_reg_compare: back to matching, then a second fault", $realtime);
    sig_register_upset("BC0_OFFSET", 0);
    wait_cycles(3 * SIG_PASS);
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
    wait_cycles(3 * SIG_PASS);
    sig_read_status(status);
    sig_register_upset("BC0_OFFSET", 7);
    wait_cycles(4 * SIG_PASS);
    sig_read_counters(counts);
    sig_register_upset("BC0_OFFSET", 7);
    wait_cycles(3 * SIG_PASS);

    $display("[%0t] sig_reg_compare: settings changed with REG_CHECK on, reference written after", $realtime);
    begin
      logic [7:0] data[$];
      longint fetch[$];
      int errors_before;
      errors_before = errors;
      reg_write(GR_REG_CRC_STATUS, '{8'h07});
      reg_write(GR_REG_UPLINK_GAP, '{8'(rw_model[GR_REG_UPLINK_GAP] + 8'($urandom_range(1, 255)))});
      reg_write(GR_REG_RATE_LIMIT, '{random_byte(), random_byte()});
      wait_cycles(4 * SIG_PASS);
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h while suspended", status));
      sig_read(GR_REG_REG_CRC, 4, data, fetch);
      check(sig_word(data, 0, 4) != sig_field32(GR_REG_REG_CRC_REF),
            "REG_CRC still equal to the reference after UPLINK_GAP changed");
      sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
      wait_cycles(4 * SIG_PASS);
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after the reference of the new image", status));

      // Show that the compare runs again
      sig_register_upset("BC0_OFFSET", 3);
      wait_cycles(SIG_FAULT_BOUND + 2);
      sig_read_status(status);
      check(status == 3'b001, $sformatf("CRC_STATUS 0x%0h after a double upset once the compare resumed, expected 0x1",
                                        status));
      sig_register_upset("BC0_OFFSET", 3);
      wait_cycles(2 * SIG_PASS + 2);
      reg_write(GR_REG_CRC_STATUS, '{8'h01});
      if (errors == errors_before) sig_reg_resumes++;
    end

    $display("[%0t] sig_reg_compare: a wrong reference, REG_CHECK cleared, then set again", $realtime);
    sig_write32(GR_REG_REG_CRC_REF, ~sig_image_crc());
    wait_cycles(4 * SIG_PASS);
    sig_read_counters(counts);
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
    wait_cycles(4 * SIG_PASS);
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h with REG_CHECK clear", status));
    reg_write(GR_REG_CRC_CTRL, '{8'h01});
    wait_cycles(4 * SIG_PASS);
    sig_read_counters(counts);
    sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
    wait_cycles(4 * SIG_PASS);
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after the right reference", status));

    $display("[%0t] sig_reg_compare: reference written one byte per transaction", $realtime);
    reg_write(GR_REG_UPLINK_GAP, '{random_byte()});
    begin
      logic [31:0] reference;
      reference = sig_image_crc();
      for (int part = 0; part < 4; part++) begin
        reg_write(8'(GR_REG_REG_CRC_REF + part), '{reference[8*part+:8]});
        wait_cycles(part == 0 ? 4 * SIG_PASS : 8);
      end
    end
    wait_cycles(4 * SIG_PASS);
    sig_read_counters(counts);
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
  endtask

  // Table compare, with the messages of the crossing driven here
  task automatic sig_test_tab_compare();
    logic [2:0] status;
    logic [15:0] counts[SIG_COUNTERS];
    logic [7:0] data[$];
    logic [31:0] right;
    logic [31:0] wrong;
    logic [31:0] other;
    test_name = "sig_tab_compare";
    right = $urandom;
    wrong = right ^ (32'd1 << $urandom_range(0, 31));
    other = ~right;

    $display("[%0t] sig_tab_compare: results load TAB_CRC with TAB_CHECK clear", $realtime);
    for (int result = 0; result < 3; result++) sig_message(1'b0, sig_epoch, $urandom);
    reg_read(GR_REG_TAB_CRC_PASSES, 1, data);
    reg_read(GR_REG_TAB_CRC, 4, data);

    $display("[%0t] sig_tab_compare: reference and TAB_CHECK, with the restart level", $realtime);
    begin
      longint fetch[$];
      logic [7:0] passes;
      int edges_before;
      int errors_before;
      bit stale;
      errors_before = errors;
      edges_before = sig_epoch_edges;
      sig_write32(GR_REG_TAB_CRC_REF, right);
      reg_write(GR_REG_CRC_CTRL, '{8'h02});
      wait_cycles(LIMIT + 2);
      check(sig_epoch_edges == edges_before + 2, $sformatf("o_tab_epoch changed %0d times for a reference write and TAB_CHECK set",
                                                           sig_epoch_edges - edges_before));
      $display("[%0t] sig_tab_compare: results of the old epoch are not compared", $realtime);
      sig_read(GR_REG_TAB_CRC_PASSES, 1, data, fetch);
      passes = data[0];
      stale = !tab_epoch;
      repeat (3) sig_message(1'b0, stale, wrong);
      sig_read(GR_REG_TAB_CRC_PASSES, 7, data, fetch);
      check(data[0] == 8'(passes + 3) && sig_word(data, 3, 4) == wrong,
            $sformatf("TAB_CRC_PASSES %0d and TAB_CRC 0x%08h after three results of the old epoch, expected %0d and 0x%08h",
                      data[0], sig_word(data, 3, 4), 8'(passes + 3), wrong));
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after equal results of the old epoch", status));
      if (errors == errors_before && stale != tab_epoch) sig_tab_stale_results++;
    end
    $display("[%0t] sig_tab_compare: one wrong result between right ones", $realtime);
    begin
      longint fetch[$];
      int errors_before;
      errors_before = errors;
      sig_message(1'b0, sig_epoch, right);
      sig_message(1'b0, sig_epoch, wrong);
      sig_read(GR_REG_TAB_CRC, 4, data, fetch);
      check(sig_word(data, 0, 4) == wrong, $sformatf("TAB_CRC 0x%08h after a wrong result, expected 0x%08h",
                                                     sig_word(data, 0, 4), wrong));
      sig_message(1'b0, sig_epoch, right);
      sig_message(1'b0, sig_epoch, other);
      sig_message(1'b0, sig_epoch, wrong);
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after single wrong results", status));
      if (errors == errors_before) sig_tab_single_bad++;
    end

    $display("[%0t] sig_tab_compare: two equal wrong results, then more", $realtime);
    sig_message(1'b0, sig_epoch, wrong);
    sig_read_status(status);
    check(status[CRC_STATUS_TAB_CRC_ERR], "TAB_CRC_ERR not set by two equal wrong results");
    reg_write(GR_REG_CRC_STATUS, '{8'h02});
    sig_message(1'b0, sig_epoch, wrong);
    sig_read_counters(counts);
    check(counts[SIG_COUNTER_TAB_CRC_ERR] == 16'd1, "a lasting table fault counted more than once");

    $display("[%0t] sig_tab_compare: back to matching and a second fault", $realtime);
    sig_message(1'b0, sig_epoch, right);
    sig_message(1'b0, sig_epoch, other);
    sig_message(1'b0, sig_epoch, other);
    sig_read_counters(counts);

    $display("[%0t] sig_tab_compare: a write report suspends until the reference is written", $realtime);
    begin
      int errors_before;
      errors_before = errors;
      reg_write(GR_REG_CRC_STATUS, '{8'h02});
      sig_message(1'b1, sig_epoch, $urandom);
      repeat (3) sig_message(1'b0, sig_epoch, wrong);
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h while the table compare is suspended", status));
      sig_write32(GR_REG_TAB_CRC_REF, wrong);
      wait_cycles(LIMIT + 2);
      $display("[%0t] sig_tab_compare: results in flight from before the restart", $realtime);
      repeat (2) sig_message(1'b0, !sig_epoch, other);
      repeat (3) sig_message(1'b0, sig_epoch, wrong);
      sig_read_status(status);
      check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after the new reference", status));
      $display("[%0t] sig_tab_compare: the resumed compare declares two equal wrong results", $realtime);
      repeat (2) sig_message(1'b0, sig_epoch, other);
      sig_read_status(status);
      check(status == 3'b010, $sformatf("CRC_STATUS 0x%0h after two equal wrong results, expected 0x2", status));
      if (errors == errors_before) sig_tab_resumes++;
    end

    $display("[%0t] sig_tab_compare: TAB_CHECK cleared, then set again", $realtime);
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    repeat (2) sig_message(1'b0, sig_epoch, other);
    reg_write(GR_REG_CRC_CTRL, '{8'h02});
    wait_cycles(LIMIT + 2);
    repeat (2) sig_message(1'b0, !sig_epoch, other);
    repeat (2) sig_message(1'b0, sig_epoch, other);

    $display("[%0t] sig_tab_compare: TAB_CHECK written again while set", $realtime);
    begin
      logic [15:0] count;
      int edges_before;
      count = sig_counter_register(SIG_COUNTER_TAB_CRC_ERR);
      edges_before = sig_epoch_edges;
      reg_write(GR_REG_CRC_CTRL, '{8'h02});
      wait_cycles(LIMIT + 2);
      check(sig_epoch_edges == edges_before, "o_tab_epoch changed when TAB_CHECK was written while set");
      repeat (2) sig_message(1'b0, sig_epoch, other);
      check(sig_counter_register(SIG_COUNTER_TAB_CRC_ERR) == count,
            "CNT_TAB_CRC_ERR counted the lasting fault again after TAB_CHECK was written while set");
    end
    sig_read_counters(counts);
    reg_read(GR_REG_TAB_CRC, 4, data);
    reg_read(GR_REG_TAB_CRC_PASSES, 1, data);
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
  endtask

  // Shadow check: a double upset of a shadow bit and of a shadowed register
  task automatic sig_test_shadow();
    logic [2:0] status;
    logic [15:0] counts[SIG_COUNTERS];
    logic [7:0] value;
    test_name = "sig_shadow";
    pulse_boundary();
    wait_cycles(4);

    $display("[%0t] sig_shadow: double upset of a shadow bit one bunch clock before a fetch", $realtime);
    sig_read_after(GR_REG_CRC_STATUS, 1, 0, value);
    check(value[CRC_STATUS_SHADOW_ERR], "SHADOW_ERR not set within three bunch clocks");
    sig_read_counters(counts);
    reg_write(GR_REG_CRC_STATUS, '{8'h04});
    sig_read_status(status);
    check(status[CRC_STATUS_SHADOW_ERR], "SHADOW_ERR cleared while the shadow still differs");
    $display("[%0t] sig_shadow: a boundary reloads the shadow", $realtime);
    pulse_boundary();
    wait_cycles(4);
    reg_write(GR_REG_CRC_STATUS, '{8'h04});
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h after the boundary", status));

    $display("[%0t] sig_shadow: a double upset inside the window of a LATENCY write", $realtime);
    reg_write(GR_REG_LATENCY, '{random_byte()});
    wait_cycles(10);
    sig_shadow_upset();
    wait_cycles(20);
    sig_read_status(status);
    check(status == 3'b000, $sformatf("CRC_STATUS 0x%0h inside the window", status));
    pulse_boundary();
    wait_cycles(4);
    sig_read_counters(counts);

    $display("[%0t] sig_shadow: CTRL written in a transaction held open", $realtime);
    begin
      bit ack;
      logic [7:0] data[$];
      longint at;
      u_master.write_regs(target_address, GR_REG_CTRL, '{8'(~rw_model[GR_REG_CTRL]) & 8'h07}, ack, 1'b1);
      sig_read_inside(GR_REG_CRC_STATUS, 1, data, at);
      check(data[0] == 8'h00, $sformatf("CRC_STATUS 0x%02h inside a CTRL write", data[0]));
      apply_write(GR_REG_CTRL, '{8'(~rw_model[GR_REG_CTRL]) & 8'h07});
      finish_transaction();
      sig_read_status(status);
    end

    $display("[%0t] sig_shadow: double upsets of LATENCY and of BC0_OFFSET with REG_CHECK on", $realtime);
    sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
    reg_write(GR_REG_CRC_CTRL, '{8'h01});
    wait_cycles(2 * SIG_PASS);
    sig_register_upset("LATENCY", $urandom_range(0, 7));
    sig_shadow_diff = 1'b1;
    wait_cycles(4 * SIG_PASS);
    sig_read_status(status);
    check(status == 3'b101, $sformatf("CRC_STATUS 0x%0h after a double upset of LATENCY, expected 0x5", status));
    sig_read_counters(counts);
    pulse_boundary();
    wait_cycles(4);
    sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
    sig_register_upset("BC0_OFFSET", $urandom_range(0, 11));
    wait_cycles(4 * SIG_PASS);
    sig_read_status(status);
    check(status == 3'b001, $sformatf("CRC_STATUS 0x%0h after a double upset of BC0_OFFSET, expected 0x1", status));
    sig_read_counters(counts);
    sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    reg_write(GR_REG_CRC_STATUS, '{8'h07});
    sig_figure_shadow();
  endtask

  // Several upsets in one bunch clock, in consecutive clocks and just before an edge
  task automatic sig_test_seu();
    logic [15:0] counts_before[SIG_COUNTERS];
    logic [15:0] counts_after[SIG_COUNTERS];
    test_name = "sig_seu";
    sig_read_counters(counts_before);

    $display("[%0t] sig_seu: two fields upset in one bunch clock", $realtime);
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      upset_target = $urandom_range(0, FIELDS - 1);
      upset_copy = $urandom_range(0, COPIES - 1);
      upset_bit = $urandom_range(0, copy_width[upset_target] - 1);
      ->upset_go;
      #2;
      upset_target = round % 2 == 0 ? (upset_target + 1) % FIELDS : BX_SHADOW;
      upset_bit = $urandom_range(0, copy_width[upset_target] - 1);
      ->upset_go;
      wait_cycles(4);
    end
    sig_read_counters(counts_after);
    check(counts_after[0] - counts_before[0] == 16'd4 && counts_after[1] - counts_before[1] == 16'd2,
          $sformatf("two upsets per bunch clock counted %0d and %0d, expected 4 and 2", counts_after[0] - counts_before[0],
                    counts_after[1] - counts_before[1]));

    $display("[%0t] sig_seu: upsets in eight consecutive bunch clocks", $realtime);
    counts_before = counts_after;
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      upset_target = CORE_SHADOW;
      upset_copy = $urandom_range(0, COPIES - 1);
      upset_bit = $urandom_range(0, copy_width[upset_target] - 1);
      ->upset_go;
    end
    wait_cycles(6);
    sig_read_counters(counts_after);
    check(counts_after[1] - counts_before[1] == 16'd8, $sformatf("eight upsets in a row counted %0d", counts_after[1] - counts_before[1]));

    $display("[%0t] sig_seu: upsets just before a bunch clock edge", $realtime);
    for (int round = 0; round < 4; round++) begin
      logic [7:0] data[$];
      realtime window_start[$];
      realtime window_end[$];
      bit ok;
      logic [15:0] count_before;
      logic [15:0] count_after;
      u_master.read_regs(target_address, GR_REG_CNT_SEU_REG, 2, data, ok, window_start, window_end);
      count_before = {data[1], data[0]};
      @(posedge clk);
      #(PERIOD - 1.5);
      upset_target = $urandom_range(0, FIELDS - 1);
      upset_copy = $urandom_range(0, COPIES - 1);
      upset_bit = $urandom_range(0, copy_width[upset_target] - 1);
      sig_seu_untracked = 1'b1;
      sig_counts_unmodelled = 1'b1;
      ->upset_go;
      #0.5;
      sig_seu_untracked = 1'b0;
      wait_cycles(6);
      sig_counts_unmodelled = 1'b0;
      u_master.read_regs(target_address, GR_REG_CNT_SEU_REG, 2, data, ok, window_start, window_end);
      count_after = {data[1], data[0]};
      check(count_after - count_before <= 16'd1,
            $sformatf("upset 1.5 ns before an edge counted %0d times", count_after - count_before));
      sig_deposit[SIG_COUNTER_SEU_REG] += longint'(count_after - count_before);
      wait_cycles(2);
    end
    sig_read_counters(counts_after);
  endtask

  realtime fetch_start[$];
  realtime fetch_end[$];
  bit set_wins_seen[7];

  logic [15:0] sig_deposit_value;

  // Load a counter of this feature with a value, as an upset of the count
  // would. The value is forced over one bunch edge, so that the counter's own
  // register takes it before the release in either simulator.
  task automatic sig_deposit_counter(int counter, logic [15:0] value);
    @(negedge clk);
    sig_deposit_value = value;
    case (counter)
      0: force u_dut.u_counters.g_counter[21].value_r = sig_deposit_value;
      1: force u_dut.u_counters.g_counter[22].value_r = sig_deposit_value;
      2: force u_dut.u_counters.g_counter[23].value_r = sig_deposit_value;
      3: force u_dut.u_counters.g_counter[24].value_r = sig_deposit_value;
      default: force u_dut.u_counters.g_counter[25].value_r = sig_deposit_value;
    endcase
    sig_deposit[counter] += longint'(value);
    @(negedge clk);
    case (counter)
      0: release u_dut.u_counters.g_counter[21].value_r;
      1: release u_dut.u_counters.g_counter[22].value_r;
      2: release u_dut.u_counters.g_counter[23].value_r;
      3: release u_dut.u_counters.g_counter[24].value_r;
      default: release u_dut.u_counters.g_counter[25].value_r;
    endcase
  endtask

  // Every counter loaded near its maximum, then driven past it
  task automatic sig_test_saturation();
    logic [15:0] counts[SIG_COUNTERS];
    logic [7:0] data[$];
    logic [31:0] right;
    logic [15:0] preloaded[SIG_COUNTERS];
    longint unsigned events_before[SIG_COUNTERS];
    test_name = "sig_saturation";
    right = $urandom;
    $display("[%0t] sig_saturation: counters cleared and loaded with 0xFFFD", $realtime);
    data = {};
    for (int index = 0; index < 2 * SIG_COUNTERS; index++) data.push_back(8'h00);
    reg_write(GR_REG_CNT_SEU_REG, data);
    for (int counter = 0; counter < SIG_COUNTERS; counter++) sig_deposit_counter(counter, 16'hFFFD);
    sig_read_counters(counts);
    foreach (counts[counter]) begin
      check(counts[counter] == 16'hFFFD, $sformatf("%s reads 0x%04h after the load", SIG_COUNTER_NAME[counter],
                                                  counts[counter]));
    end
    preloaded = counts;
    events_before = sig_event_count;
    sig_write32(GR_REG_TAB_CRC_REF, right);
    sig_write32(GR_REG_REG_CRC_REF, sig_image_crc());
    reg_write(GR_REG_CRC_CTRL, '{8'h03});
    for (int round = 0; round < 4; round++) begin
      $display("[%0t] sig_saturation: one event of every counter, round %0d", $realtime, round);
      @(negedge clk);
      upset_target = $urandom_range(0, FIELDS - 1);
      upset_copy = $urandom_range(0, COPIES - 1);
      upset_bit = 0;
      ->upset_go;
      #2;
      upset_target = CORE_SHADOW;
      ->upset_go;
      sig_message(1'b0, sig_epoch, right);
      repeat (2) sig_message(1'b0, sig_epoch, ~right);
      sig_register_upset("BC0_OFFSET", 11);
      sig_shadow_upset();
      wait_cycles(4 * SIG_PASS);
      pulse_boundary();
      wait_cycles(4);
      sig_register_upset("BC0_OFFSET", 11);
      wait_cycles(4 * SIG_PASS);
    end
    sig_read_counters(counts);
    foreach (counts[counter]) begin
      longint unsigned events;
      events = sig_event_count[counter] - events_before[counter];
      check(counts[counter] == 16'hFFFF, $sformatf("%s reads 0x%04h, not saturated", SIG_COUNTER_NAME[counter],
                                                  counts[counter]));
      check(events >= 3, $sformatf("%s saw %0d events after the load, too few to pass 65,535",
                                   SIG_COUNTER_NAME[counter], events));
      $display("[%0t] sig_saturation: %s loaded with 0xFFFD, then %0d events, reads 0x%04h", $realtime,
               SIG_COUNTER_NAME[counter], events, counts[counter]);
      if (preloaded[counter] == 16'hFFFD && counts[counter] == 16'hFFFF && events >= 3) sig_saturated_reads[counter]++;
    end
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    reg_write(GR_REG_CRC_STATUS, '{8'h07});

    $display("[%0t] sig_saturation: CNT_SEU_REG carries from 0x00FF between the bytes of a read", $realtime);
    reg_write(GR_REG_CNT_SEU_REG, '{8'h00});
    sig_deposit_counter(0, 16'h00FF);
    for (int round = 0; round < 2; round++) begin
      bit ack;
      fork
        u_master.read_regs(target_address, GR_REG_CNT_SEU_REG + 8'(round), 2 - round, data, ack, fetch_start,
                           fetch_end);
        begin
          repeat (28 + 3) @(posedge master_scl);
          @(negedge clk);
          upset_target = $urandom_range(0, FIELDS - 1);
          upset_copy = $urandom_range(0, COPIES - 1);
          upset_bit = 0;
          ->upset_go;
        end
      join
      check_read(GR_REG_CNT_SEU_REG + 8'(round), data, fetch_start, fetch_end);
      if (round == 0) check({data[1], data[0]} == 16'h00FF, $sformatf("CNT_SEU_REG read 0x%02h%02h, latched 0x00FF",
                                                                     data[1], data[0]));
    end
  endtask

  // W1C, latched reads and clears
  task automatic sig_test_status();
    logic [2:0] status;
    logic [15:0] counts[SIG_COUNTERS];
    logic [7:0] data[$];
    longint fetch[$];
    logic [31:0] right;
    test_name = "sig_status";
    right = $urandom;

    $display("[%0t] sig_status: every status bit set, then cleared one at a time", $realtime);
    sig_write32(GR_REG_TAB_CRC_REF, right);
    sig_write32(GR_REG_REG_CRC_REF, ~sig_image_crc());
    reg_write(GR_REG_CRC_CTRL, '{8'h03});
    repeat (2) sig_message(1'b0, sig_epoch, ~right);
    pulse_boundary();
    wait_cycles(4);
    sig_shadow_upset();
    wait_cycles(4 * SIG_PASS);
    pulse_boundary();
    reg_write(GR_REG_CRC_CTRL, '{8'h00});
    sig_read_status(status);
    check(status == 3'b111, $sformatf("CRC_STATUS 0x%0h, expected all three bits", status));
    reg_write(GR_REG_CRC_STATUS, '{8'hF8});
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      reg_write(GR_REG_CRC_STATUS, '{8'(1 << bit_index)});
      sig_read_status(status);
    end

    $display("[%0t] sig_status: a table fault declared around the clear of its bit", $realtime);
    reg_write(GR_REG_CRC_CTRL, '{8'h02});
    wait_cycles(LIMIT + 2);
    for (int offset = -3; offset <= 3; offset++) begin
      bit ack;
      realtime fall8;
      sig_message(1'b0, sig_epoch, ~right);
      u_master.start_condition();
      u_master.write_byte({target_address, 1'b0}, ack);
      u_master.write_byte(GR_REG_CRC_STATUS, ack);
      fall8 = u_master.last_fall + 8.0 * (T_LOW + T_HIGH);
      fork
        u_master.write_byte(8'h02, ack);
        begin
          #(fall8 - $realtime + (SIG_EDGE_DELAY + offset - 1) * PERIOD);
          @(negedge clk);
          tab_msg_valid = 1'b1;
          tab_msg = '{write: 1'b0, epoch: sig_epoch, signature: ~right};
          @(negedge clk);
          tab_msg_valid = 1'b0;
        end
      join
      apply_write(GR_REG_CRC_STATUS, '{8'h02});
      finish_transaction();
      u_master.read_regs(target_address, GR_REG_CRC_STATUS, 1, data, ack, fetch_start, fetch_end);
      $display("[%0t] sig_status: declaring result %0d bunch clocks from the clear, TAB_CRC_ERR reads %0d",
               $realtime, offset, data[0][CRC_STATUS_TAB_CRC_ERR]);
      set_wins_seen[offset+3] = data[0][CRC_STATUS_TAB_CRC_ERR];
      sig_status[CRC_STATUS_TAB_CRC_ERR] = data[0][CRC_STATUS_TAB_CRC_ERR];
      sig_message(1'b0, sig_epoch, right);
      reg_write(GR_REG_CRC_STATUS, '{8'h02});
    end
    for (int offset = 1; offset < 7; offset++) begin
      check(set_wins_seen[offset] >= set_wins_seen[offset-1], "TAB_CRC_ERR after a clear is not monotonic in time");
    end
    check(set_wins_seen[6] && !set_wins_seen[0], "TAB_CRC_ERR around its clear never both cleared and kept");
    reg_write(GR_REG_CRC_CTRL, '{8'h00});

    $display("[%0t] sig_status: TAB_CRC changed between the bytes of a read", $realtime);
    for (int round = 0; round < 2; round++) begin
      bit ack;
      fork
        u_master.read_regs(target_address, GR_REG_TAB_CRC + 8'(round), 4 - round, data, ack, fetch_start, fetch_end);
        begin
          repeat (28 + 3) @(posedge master_scl);
          sig_message(1'b0, sig_epoch, $urandom);
        end
      join
      check_read(GR_REG_TAB_CRC + 8'(round), data, fetch_start, fetch_end);
    end

    $display("[%0t] sig_status: REG_CRC changed by a double upset between the bytes of a read", $realtime);
    for (int round = 0; round < 2; round++) begin
      bit ack;
      fork
        u_master.read_regs(target_address, GR_REG_REG_CRC + 8'(round), 4 - round, data, ack, fetch_start, fetch_end);
        begin
          repeat (28 + 1) @(posedge master_scl);
          sig_register_upset("BC0_OFFSET", 4 + round);
        end
      join
      check_read(GR_REG_REG_CRC + 8'(round), data, fetch_start, fetch_end);
    end

    $display("[%0t] sig_status: counters cleared by a write to either byte", $realtime);
    for (int counter = 0; counter < SIG_COUNTERS; counter++) begin
      reg_write(8'(GR_REG_CNT_SEU_REG + 2 * counter + $urandom_range(0, 1)), '{random_byte()});
    end
    sig_read_counters(counts);
    foreach (counts[counter]) check(counts[counter] == 0, $sformatf("%s not cleared", SIG_COUNTER_NAME[counter]));
  endtask

  // i_rst_n in the middle of a pass, with a write in the first bunch clock after it
  task automatic sig_test_reset();
    logic [7:0] data[$];
    longint fetch[$];
    logic [15:0] counts[SIG_COUNTERS];
    test_name = "sig_reset";
    sig_write32(GR_REG_REG_CRC_REF, 32'h1234_5678);
    sig_write32(GR_REG_TAB_CRC_REF, 32'h9ABC_DEF0);
    reg_write(GR_REG_CRC_CTRL, '{8'h03});
    sig_message(1'b0, sig_epoch, $urandom);
    for (int round = 0; round < 3; round++) begin
      longint released;
      bit ack;
      logic [7:0] value;
      int errors_before;
      int walker_byte;
      errors_before = errors;
      wait_cycles($urandom_range(1, 2 * SIG_PASS));
      while (sig_walk_held || sig_walk_index == 0 || sig_walk_index >= SIG_IMAGE_BYTES - 1) @(negedge clk);
      $display("[%0t] sig_reset: i_rst_n low at walker byte %0d", $realtime, sig_walk_index);
      @(negedge clk);
      walker_byte = sig_walk_index;
      rst_n = 1'b0;
      wait_cycles(3);
      reset_models();
      rst_n = 1'b1;
      released = cycle;
      value = random_byte();
      u_master.write_regs(target_address, GR_REG_RAMP_SETTLE, '{value}, ack);
      check(ack, "write in the first bunch clock after i_rst_n not acknowledged");
      apply_write(GR_REG_RAMP_SETTLE, '{value});
      apply_stop();
      check(tab_epoch == 1'b0, "o_tab_epoch not 0 after i_rst_n");
      sig_read(GR_REG_CNT_SEU_REG, 8'h20, data, fetch);
      sig_expect_reg_crc("after i_rst_n");
      if (errors == errors_before && walker_byte > 0) sig_resets_mid_pass++;
    end
    sig_read_counters(counts);
  endtask

  // ---------------------------------------------------------------------------
  // Entry points

  task automatic sig_tests(string tests);
    if (tests == "sig_crc") begin
      sig_test_crc_self();
      sig_test_image();
      sig_test_passes();
      sig_test_poll();
      sig_test_discard();
    end
    if (tests == "sig_compare") begin
      sig_test_reg_compare();
      sig_test_tab_compare();
    end
    if (tests == "sig_shadow") begin
      sig_test_shadow();
      sig_test_seu();
    end
    if (tests == "sig_status") begin
      sig_test_status();
      sig_test_saturation();
      sig_test_reset();
    end
  endtask

  function automatic void sig_report();
    $display("  cover sig_register_passes: %0d", sig_passes_seen);
    $display("  cover sig_discards: %0d", sig_discards);
    $display("  cover sig_faults_declared: %0d", sig_declared);
    $display("  cover sig_epoch_toggles: %0d", sig_epoch_toggles);
    $display("  cover sig_old_epoch_results: %0d", sig_old_epoch_results);
    $display("  cover sig_upsets_register_file: %0d", sig_seu_upsets[0]);
    $display("  cover sig_upsets_shadows: %0d", sig_seu_upsets[1]);
    $display("  cover sig_reg_fault: %0d", sig_reg_faults_read);
    $display("  cover sig_tab_fault: %0d", sig_tab_faults_read);
    $display("  cover sig_shadow_fault: %0d", sig_shadow_faults_read);
    $display("  cover sig_reg_single_bad: %0d", sig_reg_single_bad);
    $display("  cover sig_tab_single_bad: %0d", sig_tab_single_bad);
    $display("  cover sig_reg_discard: %0d", sig_reg_discards_seen);
    $display("  cover sig_reg_resume: %0d", sig_reg_resumes);
    $display("  cover sig_tab_resume: %0d", sig_tab_resumes);
    $display("  cover sig_tab_stale_epoch: %0d", sig_tab_stale_results);
    foreach (sig_saturated_reads[counter]) begin
      $display("  cover %s: %0d", SIG_SATURATION_COVER[counter], sig_saturated_reads[counter]);
    end
    $display("  cover sig_reset_mid_pass: %0d", sig_resets_mid_pass);
  endfunction
