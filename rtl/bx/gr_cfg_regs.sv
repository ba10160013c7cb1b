// Configuration register file and shadows

module gr_cfg_regs
  import gr_pkg::*;
#(
    parameter  build_e BUILD  = BUILD_CONT,
    parameter  int CHANNELS   = CONT_CHANNELS,
    parameter  int COLUMNS    = CONT_COLUMNS,
    localparam int IND_ADDR_W = 16,
    localparam int IND_DATA_W = 64,
    localparam int CRC_CTRL_W = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_wr_valid,
    input  logic        [           7:0] i_wr_addr,
    input  logic        [           7:0] i_wr_data,
    input  logic        [           7:0] i_rd_addr,
    output logic        [           7:0] o_rd_data,
    input  logic                         i_ind_data_load,
    input  logic        [IND_DATA_W-1:0] i_ind_data,
    input  logic                         i_open,
    input  logic                         i_boundary,
    output bx_cfg_t                      o_bx_cfg,
    output core_cfg_t                    o_core_cfg,
    output logic                         o_cfg_load,
    output direct_cfg_t                  o_direct,
    output tp_ctrl_t                     o_tp_ctrl,
    output logic        [IND_ADDR_W-1:0] o_ind_addr,
    output logic        [IND_DATA_W-1:0] o_ind_data,
    output logic        [CRC_CTRL_W-1:0] o_crc_ctrl,
    output sig_t                         o_reg_crc_ref,
    output sig_t                         o_tab_crc_ref,
    output reg_image_t                   o_image,
    output logic                         o_image_write,
    output logic                         o_shadow_diff,
    output logic                         o_ctrl_diff,
    output logic                         o_seu_reg,
    output logic                         o_seu_shadow
);

  localparam int VALUE_W = 64;
  localparam int MAX_BYTES = VALUE_W / 8;
  localparam int CTRL_W = 3;
  localparam int DEPTH_MIN = 4;
  localparam int TRUNC_MIN = 4;
  localparam int TIME_SRC_W = $bits(time_src_e);
  localparam int GAIN_MODE_W = $bits(gain_mode_e);
  localparam int GAIN_FIELD_W = CODE_W + GAIN_MODE_W;
  localparam int GAIN_CTRL_BYTES = 2;
  localparam int CORE_SHADOW_W = (BUILD == BUILD_CONT) ? CORE_CFG_W : CORE_CFG_W - TIME_SRC_W;

  // TIME_SRC sits in core_cfg_t just above the two gain fields
  localparam int TIME_SRC_LSB = GAIN_MODE_W + CODE_W;

  // Fields held in the register file
  localparam int F_CTRL = 0;
  localparam int F_LATENCY = 1;
  localparam int F_WINDOW = 2;
  localparam int F_DEPTH = 3;
  localparam int F_TRIG_CTRL = 4;
  localparam int F_BC0_OFFSET = 5;
  localparam int F_RATE_WINDOW = 6;
  localparam int F_RATE_LIMIT = 7;
  localparam int F_AQ_HIGH_WATER = 8;
  localparam int F_UPLINK_GAP = 9;
  localparam int F_CH_MASK = 10;
  localparam int F_RESOLUTION = 11;
  localparam int F_RAMP_RESET = 12;
  localparam int F_RAMP_SETTLE = 13;
  localparam int F_PED_CTRL = 14;
  localparam int F_TRUNC_LIMIT = 15;
  localparam int F_DERAND_HW = 16;
  localparam int F_FE_SETTLE = 17;
  localparam int F_ADC_SETTLE = 18;
  localparam int F_HOLD_LIMIT = 19;
  localparam int F_IND_ADDR = 20;
  localparam int F_IND_DATA = 21;
  localparam int F_CRC_CTRL = 22;
  localparam int F_REG_CRC_REF = 23;
  localparam int F_TAB_CRC_REF = 24;
  localparam int FIELDS = 25;

  typedef struct packed {
    logic [7:0]         addr;
    int                 width;
    logic [VALUE_W-1:0] reset;
  } field_desc_t;

  localparam field_desc_t FIELD[FIELDS] = '{
      '{GR_REG_CTRL, CTRL_W, 64'd0},
      '{GR_REG_LATENCY, 8, 64'd128},
      '{GR_REG_WINDOW, 2, 64'd0},
      '{GR_REG_DEPTH, NCOL_W, 64'(COLUMNS)},
      '{GR_REG_TRIG_CTRL, 3, 64'd0},
      '{GR_REG_BC0_OFFSET, BCID_W, 64'd0},
      '{GR_REG_RATE_WINDOW, 16, 64'd40000},
      '{GR_REG_RATE_LIMIT, 16, 64'd1000},
      '{GR_REG_AQ_HIGH_WATER, 5, 64'd12},
      '{GR_REG_UPLINK_GAP, 8, 64'd1},
      '{GR_REG_CH_MASK, CH_MAX, 64'd0},
      '{GR_REG_RESOLUTION, 4, 64'(RES_MAX)},
      '{GR_REG_RAMP_RESET, 8, 64'd40},
      '{GR_REG_RAMP_SETTLE, 8, 64'd40},
      '{GR_REG_PED_CTRL, 4, 64'd0},
      '{GR_REG_TRUNC_LIMIT, WCNT_W, 64'd511},
      '{GR_REG_DERAND_HW, WCNT_W, 64'd384},
      '{GR_REG_FE_SETTLE, 16, 64'd10},
      '{GR_REG_ADC_SETTLE, 16, 64'd6},
      '{GR_REG_HOLD_LIMIT, 16, 64'd20000},
      '{GR_REG_IND_ADDR, IND_ADDR_W, 64'd0},
      '{GR_REG_IND_DATA, IND_DATA_W, 64'd0},
      '{GR_REG_CRC_CTRL, CRC_CTRL_W, 64'd0},
      '{GR_REG_REG_CRC_REF, SIG_W, 64'd0},
      '{GR_REG_TAB_CRC_REF, SIG_W, 64'd0}
  };

  localparam chmask_t CHANNEL_MASK = chmask_t'((65'd1 << CHANNELS) - 1);

  // Register image in walking order: CTRL, 0x04 to 0x17, 0x20 to 0x2F, FINE_CTRL, GAIN_CTRL
  localparam int IMAGE_LATENCY = 1;
  localparam int IMAGE_RESOLUTION = 21;
  localparam int IMAGE_FINE_CTRL = 37;
  localparam int IMAGE_GAIN_CTRL = 38;
  localparam int READ_PORTS = REG_IMAGE_BYTES + 1;

  function automatic logic [7:0] image_addr(int position);
    if (position < IMAGE_LATENCY) return GR_REG_CTRL;
    if (position < IMAGE_RESOLUTION) return GR_REG_LATENCY + 8'(position - IMAGE_LATENCY);
    if (position < IMAGE_FINE_CTRL) return GR_REG_RESOLUTION + 8'(position - IMAGE_RESOLUTION);
    if (position < IMAGE_GAIN_CTRL) return GR_REG_FINE_CTRL;
    return GR_REG_GAIN_CTRL + 8'(position - IMAGE_GAIN_CTRL);
  endfunction

  localparam bx_cfg_t BX_CFG_RESET = '{
      latency: 8'(FIELD[F_LATENCY].reset),
      window: 2'(FIELD[F_WINDOW].reset),
      depth: ncol_t'(COLUMNS),
      ext_trig_en: 1'b0,
      valid_en: 1'b0,
      automask_en: 1'b0,
      rate_window: 16'(FIELD[F_RATE_WINDOW].reset),
      rate_limit: 16'(FIELD[F_RATE_LIMIT].reset),
      aq_high_water: 5'(FIELD[F_AQ_HIGH_WATER].reset),
      ch_mask: '0,
      fe_settle: 16'(FIELD[F_FE_SETTLE].reset),
      adc_settle: 16'(FIELD[F_ADC_SETTLE].reset),
      hold_limit: 16'(FIELD[F_HOLD_LIMIT].reset)
  };

  // GAIN_CTRL stores SWITCH and MODE, and its bits 3:2 read 0
  localparam logic [GAIN_FIELD_W-1:0] GAIN_FIELD_RESET = {
    GAIN_CTRL_RESET[GAIN_CTRL_SWITCH_LSB+:CODE_W], GAIN_CTRL_RESET[GAIN_CTRL_MODE_LSB+:GAIN_MODE_W]
  };

  // Core snapshot reset, with TIME_SRC left out of the train build's copies
  localparam logic [CORE_CFG_W-1:0] CORE_RESET_BITS = CORE_CFG_RESET;
  localparam logic [CORE_CFG_W-1:0] CORE_RESET_KEPT = (BUILD == BUILD_CONT) ? CORE_RESET_BITS : {
    TIME_SRC_W'(0),
    CORE_RESET_BITS[CORE_CFG_W-1:TIME_SRC_LSB+TIME_SRC_W],
    CORE_RESET_BITS[TIME_SRC_LSB-1:0]
  };

  typedef logic [VALUE_W-1:0] value_t;

  value_t field_q[FIELDS];
  bx_cfg_t bx_next;
  core_cfg_t core_next;
  bx_cfg_t bx_shadow;
  core_cfg_t core_shadow;
  logic [CTRL_W-1:0] ctrl_applied;
  logic load;
  logic boundary_pending_r;
  logic cfg_load_r;
  logic [3:0] resolution;
  logic [15:0] tp_stored;
  time_src_e time_src;
  logic [7:0] fine_stored;
  logic [GAIN_FIELD_W-1:0] gain_field;
  logic [8*GAIN_CTRL_BYTES-1:0] gain_stored;
  logic [8*GAIN_CTRL_BYTES-1:0] gain_merged;
  logic [GAIN_FIELD_W-1:0] gain_next;
  logic gain_written;
  gain_mode_e gain_mode;
  code_t gain_switch;
  logic unused_gain_reserved;
  logic [CORE_SHADOW_W-1:0] core_shadow_d;
  logic [CORE_SHADOW_W-1:0] core_shadow_q;
  logic [7:0] port_addr[READ_PORTS];
  logic [7:0] port_data[READ_PORTS];
  logic [REG_IMAGE_BYTES-1:0] image_hit;
  logic tp_shadow_diff;
  logic [FIELDS-1:0] field_disagree;
  logic bx_disagree;
  logic core_disagree;
  logic ctrl_disagree;
  logic tp_field_disagree;
  logic tp_shadow_disagree;
  logic fine_disagree;
  logic gain_disagree;

  // Register file, one triplicated register per field
  for (genvar field = 0; field < FIELDS; field++) begin : g_field
    localparam int WIDTH = FIELD[field].width;
    localparam int BYTES = (WIDTH + 7) / 8;

    logic [WIDTH-1:0] voted;
    value_t merged;
    logic written;

    // Merge the written byte, or a read response into IND_DATA
    always_comb begin
      value_t value;
      value   = value_t'(voted);
      written = 1'b0;
      for (int index = 0; index < MAX_BYTES; index++) begin
        if (index < BYTES && i_wr_valid && i_wr_addr == 8'(FIELD[field].addr + index)) begin
          value[8*index+:8] = i_wr_data;
          written = 1'b1;
        end
      end
      if (field == F_IND_DATA && i_ind_data_load) begin
        value   = value_t'(i_ind_data);
        written = 1'b1;
      end
      merged = value;
    end

    if (WIDTH < VALUE_W) begin : g_unused
      logic unused_high;
      assign unused_high = ^merged[VALUE_W-1:WIDTH];
    end

    gr_cfg_tmr #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(FIELD[field].reset[WIDTH-1:0])
    ) u_field (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (written),
        .i_d       (merged[WIDTH-1:0]),
        .o_q       (voted),
        .o_disagree(field_disagree[field])
    );

    assign field_q[field] = value_t'(voted);
  end

  // Read one byte per port; bits above a field's width read 0
  assign port_addr[0] = i_rd_addr;

  for (genvar position = 0; position < REG_IMAGE_BYTES; position++) begin : g_image_port
    assign port_addr[position+1] = image_addr(position);
  end

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_read_port
    always_comb begin
      port_data[port] = '0;
      for (int field = 0; field < FIELDS; field++) begin
        for (int index = 0; index < MAX_BYTES; index++) begin
          if (index < (FIELD[field].width + 7) / 8 && port_addr[port] == 8'(FIELD[field].addr + index)) begin
            port_data[port] = field_q[field][8*index+:8];
          end
        end
      end
      for (int index = 0; index < 2; index++) begin
        if (port_addr[port] == 8'(GR_REG_TP_CTRL + index)) begin
          port_data[port] = tp_stored[8*index+:8];
        end
        if (port_addr[port] == 8'(GR_REG_GAIN_CTRL + index)) begin
          port_data[port] = gain_stored[8*index+:8];
        end
      end
      if (port_addr[port] == GR_REG_FINE_CTRL) begin
        port_data[port] = fine_stored;
      end
    end
  end

  assign o_rd_data = port_data[0];

  // Image bytes as a read returns them
  for (genvar position = 0; position < REG_IMAGE_BYTES; position++) begin : g_image
    assign o_image[position]   = port_data[position+1];
    assign image_hit[position] = i_wr_valid && i_wr_addr == image_addr(position);
  end

  assign o_image_write = |image_hit;

  // Clamp the bunch-domain settings on their way into the shadows
  always_comb begin
    bx_next = '0;
    bx_next.latency = 8'(field_q[F_LATENCY]);
    if (bx_next.latency == '0) bx_next.latency = 8'd1;
    bx_next.window = 2'(field_q[F_WINDOW]);
    bx_next.depth  = ncol_t'(field_q[F_DEPTH]);
    if (bx_next.depth < ncol_t'(DEPTH_MIN)) bx_next.depth = ncol_t'(DEPTH_MIN);
    if (bx_next.depth > ncol_t'(COLUMNS)) bx_next.depth = ncol_t'(COLUMNS);
    bx_next.ext_trig_en = field_q[F_TRIG_CTRL][TRIG_EXT_EN];
    bx_next.valid_en = field_q[F_TRIG_CTRL][TRIG_VALID_EN];
    bx_next.automask_en = field_q[F_TRIG_CTRL][TRIG_AUTOMASK_EN];
    bx_next.rate_window = 16'(field_q[F_RATE_WINDOW]);
    if (bx_next.rate_window == '0) bx_next.rate_window = 16'd1;
    bx_next.rate_limit = 16'(field_q[F_RATE_LIMIT]);
    bx_next.aq_high_water = 5'(field_q[F_AQ_HIGH_WATER]);
    bx_next.ch_mask = chmask_t'(field_q[F_CH_MASK]) & CHANNEL_MASK;
    bx_next.fe_settle = 16'(field_q[F_FE_SETTLE]);
    bx_next.adc_settle = 16'(field_q[F_ADC_SETTLE]);
    bx_next.hold_limit = 16'(field_q[F_HOLD_LIMIT]);
  end

  // Clamp the core settings on their way into the snapshot
  assign resolution = 4'(field_q[F_RESOLUTION]);

  always_comb begin
    core_next = '0;
    core_next.ch_mask = chmask_t'(field_q[F_CH_MASK]) & CHANNEL_MASK;
    if (resolution < 4'(RES_MIN)) begin
      core_next.res_code = '0;
    end else if (resolution > 4'(RES_MAX)) begin
      core_next.res_code = res_t'(RES_MAX - RES_MIN);
    end else begin
      core_next.res_code = res_t'(resolution - 4'(RES_MIN));
    end
    core_next.ramp_reset = 8'(field_q[F_RAMP_RESET]);
    if (core_next.ramp_reset == '0) core_next.ramp_reset = 8'd1;
    core_next.ramp_settle = 8'(field_q[F_RAMP_SETTLE]);
    core_next.ped_sub_en  = {field_q[F_PED_CTRL][PED_SUB_HIGH], field_q[F_PED_CTRL][PED_SUB_LOW]};
    core_next.ped_sup_en  = {field_q[F_PED_CTRL][PED_SUP_HIGH], field_q[F_PED_CTRL][PED_SUP_LOW]};
    core_next.trunc_limit = wcnt_t'(field_q[F_TRUNC_LIMIT]);
    if (core_next.trunc_limit < wcnt_t'(TRUNC_MIN)) core_next.trunc_limit = wcnt_t'(TRUNC_MIN);
    core_next.derand_high_water = wcnt_t'(field_q[F_DERAND_HW]);
    core_next.time_src = time_src;
    core_next.gain_mode = gain_mode;
    core_next.gain_switch = gain_switch;
  end

  // Hold a boundary that falls inside a transaction until its STOP
  assign load = (i_boundary || boundary_pending_r) && !i_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_pending_r <= 1'b0;
      cfg_load_r         <= 1'b0;
    end else begin
      boundary_pending_r <= (i_boundary || boundary_pending_r) && i_open;
      cfg_load_r         <= load;
    end
  end

  // Shadows and snapshot
  gr_cfg_tmr #(
      .WIDTH      ($bits(bx_cfg_t)),
      .RESET_VALUE(BX_CFG_RESET)
  ) u_bx_shadow (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load),
      .i_d       (bx_next),
      .o_q       (bx_shadow),
      .o_disagree(bx_disagree)
  );

  // Leave TIME_SRC out of the train build's copies. It is fixed there, and
  // the kept copies would otherwise hold three constant flops that the logic
  // behind them cannot fold.
  gr_cfg_tmr #(
      .WIDTH      (CORE_SHADOW_W),
      .RESET_VALUE(CORE_RESET_KEPT[CORE_SHADOW_W-1:0])
  ) u_core_shadow (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (load),
      .i_d       (core_shadow_d),
      .o_q       (core_shadow_q),
      .o_disagree(core_disagree)
  );

  // Apply CTRL only outside a transaction, so it acts after the STOP
  gr_cfg_tmr #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE(CTRL_W'(FIELD[F_CTRL].reset))
  ) u_ctrl_applied (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (!i_open),
      .i_d       (CTRL_W'(field_q[F_CTRL])),
      .o_q       (ctrl_applied),
      .o_disagree(ctrl_disagree)
  );

  // Direct settings
  always_comb begin
    o_direct = '0;
    o_direct.run = ctrl_applied[CTRL_RUN];
    o_direct.cal_en = ctrl_applied[CTRL_CAL_EN];
    o_direct.pwr_force = ctrl_applied[CTRL_PWR_FORCE];
    o_direct.bc0_offset = bcid_t'(field_q[F_BC0_OFFSET]);
    o_direct.uplink_gap = 8'(field_q[F_UPLINK_GAP]);
    if (o_direct.uplink_gap == '0) o_direct.uplink_gap = 8'd1;
  end

  gr_cfg_tp_ctrl #(
      .BUILD(BUILD)
  ) u_tp_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (i_wr_valid),
      .i_wr_addr        (i_wr_addr),
      .i_wr_data        (i_wr_data),
      .i_load           (load),
      .o_tp_ctrl        (o_tp_ctrl),
      .o_stored         (tp_stored),
      .o_shadow_diff    (tp_shadow_diff),
      .o_field_disagree (tp_field_disagree),
      .o_shadow_disagree(tp_shadow_disagree)
  );

  // Time source of the channel words, in the continuous build only
  if (BUILD == BUILD_CONT) begin : g_fine_ctrl
    logic field;
    logic written;

    assign written = i_wr_valid && i_wr_addr == GR_REG_FINE_CTRL;

    gr_cfg_tmr #(
        .WIDTH      (1),
        .RESET_VALUE(1'(TIME_SRC_WILK))
    ) u_fine_field (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (written),
        .i_d       (i_wr_data[FINE_CTRL_TIME_SRC]),
        .o_q       (field),
        .o_disagree(fine_disagree)
    );

    assign time_src = time_src_e'(field);
    assign core_shadow_d = core_next;
    assign core_shadow = core_shadow_q;
    assign fine_stored = 8'(field) << FINE_CTRL_TIME_SRC;
  end else begin : g_no_fine_ctrl
    logic unused_time_src;

    assign time_src = TIME_SRC_WILK;
    assign fine_stored = '0;
    assign fine_disagree = 1'b0;
    assign core_shadow_d = {
      core_next[CORE_CFG_W-1:TIME_SRC_LSB+TIME_SRC_W], core_next[TIME_SRC_LSB-1:0]
    };
    assign core_shadow = {
      core_shadow_q[CORE_SHADOW_W-1:TIME_SRC_LSB], TIME_SRC_WILK, core_shadow_q[TIME_SRC_LSB-1:0]
    };
    assign unused_time_src = core_next.time_src;
  end

  // Gain selection, in both builds, at its register bits
  always_comb begin
    gain_stored = '0;
    gain_stored[GAIN_CTRL_MODE_LSB+:GAIN_MODE_W] = gain_mode;
    gain_stored[GAIN_CTRL_SWITCH_LSB+:CODE_W] = gain_switch;
  end

  // Merge a written byte
  always_comb begin
    gain_merged  = gain_stored;
    gain_written = 1'b0;
    for (int index = 0; index < GAIN_CTRL_BYTES; index++) begin
      if (i_wr_valid && i_wr_addr == 8'(GR_REG_GAIN_CTRL + index)) begin
        gain_merged[8*index+:8] = i_wr_data;
        gain_written = 1'b1;
      end
    end
  end

  assign gain_next = {
    gain_merged[GAIN_CTRL_SWITCH_LSB+:CODE_W], gain_merged[GAIN_CTRL_MODE_LSB+:GAIN_MODE_W]
  };
  assign unused_gain_reserved = ^gain_merged[GAIN_CTRL_SWITCH_LSB-1:GAIN_CTRL_MODE_LSB+GAIN_MODE_W];

  gr_cfg_tmr #(
      .WIDTH      (GAIN_FIELD_W),
      .RESET_VALUE(GAIN_FIELD_RESET)
  ) u_gain_field (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (gain_written),
      .i_d       (gain_next),
      .o_q       (gain_field),
      .o_disagree(gain_disagree)
  );

  assign gain_switch = gain_field[GAIN_MODE_W+:CODE_W];
  assign gain_mode = gain_mode_e'(gain_field[GAIN_MODE_W-1:0]);

  assign o_bx_cfg = bx_shadow;
  assign o_core_cfg = core_shadow;
  assign o_cfg_load = cfg_load_r;
  assign o_ind_addr = IND_ADDR_W'(field_q[F_IND_ADDR]);
  assign o_ind_data = IND_DATA_W'(field_q[F_IND_DATA]);
  assign o_crc_ctrl = CRC_CTRL_W'(field_q[F_CRC_CTRL]);
  assign o_reg_crc_ref = sig_t'(field_q[F_REG_CRC_REF]);
  assign o_tab_crc_ref = sig_t'(field_q[F_TAB_CRC_REF]);

  // Compare each shadow with what the next boundary would load
  assign o_shadow_diff = bx_shadow != bx_next || core_shadow_q != core_shadow_d || tp_shadow_diff;
  assign o_ctrl_diff = ctrl_applied != CTRL_W'(field_q[F_CTRL]);

  // Collect copy disagreements by group
  assign o_seu_reg = |field_disagree || tp_field_disagree || fine_disagree || gain_disagree;
  assign o_seu_shadow = bx_disagree || core_disagree || ctrl_disagree || tp_shadow_disagree;

`ifndef SYNTHESIS

  a_load_outside_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_load |-> $past(!i_open));

  a_pending_only_inside_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) boundary_pending_r |-> $past(i_open));

  // The shadows change only at a load, or by an upset that their vote reports
  a_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !o_cfg_load && !bx_disagree && !core_disagree |-> $stable(
      o_bx_cfg
  ) && $stable(
      o_core_cfg
  ));

  a_boundary_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_boundary |=> o_cfg_load || boundary_pending_r);

  a_bx_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bx_cfg.latency != '0 && o_bx_cfg.rate_window != '0
      && o_bx_cfg.depth >= ncol_t'(DEPTH_MIN) && o_bx_cfg.depth <= ncol_t'(COLUMNS)
      && (o_bx_cfg.ch_mask & ~CHANNEL_MASK) == '0);

  a_core_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_cfg.res_code <= res_t'(RES_MAX - RES_MIN) && o_core_cfg.ramp_reset != '0
      && o_core_cfg.trunc_limit >= wcnt_t'(TRUNC_MIN)
      && (o_core_cfg.ch_mask & ~CHANNEL_MASK) == '0);

  // The snapshot takes every core field as it stood at the load
  a_core_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_load |-> o_core_cfg == $past(
      core_next
  ));

  a_gain_reserved_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_addr == GR_REG_GAIN_CTRL |->
      o_rd_data[GAIN_CTRL_SWITCH_LSB-1:GAIN_CTRL_MODE_LSB+GAIN_MODE_W] == '0);

  // Each image byte is what a read of its address returns
  for (genvar position = 0; position < REG_IMAGE_BYTES; position++) begin : g_image_checks
    a_image_as_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_addr == image_addr(
        position
    ) |-> o_image[position] == o_rd_data);
  end

  a_direct_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_direct.uplink_gap != '0);

  if (BUILD == BUILD_TRAIN) begin : g_train_checks
    a_train_wilkinson :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_core_cfg.time_src == TIME_SRC_WILK);
  end

`endif

endmodule
