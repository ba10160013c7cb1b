// Configuration: I2C target, registers and counters

module gr_cfg
  import gr_pkg::*;
#(
    parameter build_e BUILD    = BUILD_CONT,
    parameter int     CHANNELS = CONT_CHANNELS,
    parameter int     COLUMNS  = CONT_COLUMNS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_scl,
    input  logic                          i_sda,
    output logic                          o_sda_oe,
    input  logic         [           7:0] i_chip_id,
    input  logic                          i_boundary,
    output bx_cfg_t                       o_bx_cfg,
    output core_cfg_t                     o_core_cfg,
    output logic                          o_cfg_load,
    output direct_cfg_t                   o_direct,
    output tp_ctrl_t                      o_tp_ctrl,
    output chmask_t                       o_automask_clear,
    output logic                          o_sreq_bx,
    output logic                          o_sreq_core,
    input  chmask_t                       i_automask,
    input  bcid_t                         i_status_bcid,
    input  evnum_t                        i_status_evcount,
    input  logic         [   ORBIT_W-1:0] i_status_orbit,
    input  logic                          i_status_running,
    input  logic                          i_status_busy,
    input  logic                          i_status_sreset,
    input  logic                          i_core_in_reset,
    input  logic                          i_status_train,
    input  ncol_t                         i_free_count,
    input  logic         [AQ_LEVEL_W-1:0] i_aq_level,
    input  train_phase_e                  i_train_phase,
    input  logic                          i_cnt_sec,
    input  logic                          i_cnt_ded,
    input  logic                          i_cnt_blind,
    input  logic                          i_cnt_overflow,
    input  logic                          i_cnt_veto,
    input  logic         [        CH_W:0] i_cnt_automask_n,
    input  fault_count_t                  i_cnt_timeout,
    input  fault_count_t                  i_cnt_stuck,
    input  logic                          i_cnt_truncated,
    input  logic                          i_cnt_wrong_phase,
    input  logic                          i_cnt_lost_valid,
    input  logic         [          15:0] i_cnt_lost_count,
    input  logic                          i_cnt_frame,
    input  fault_count_t                  i_cnt_ped_stale,
    input  logic                          i_cnt_dropped_hits,
    input  fault_count_t                  i_cnt_tp_lost,
    input  logic                          i_cnt_tp_missing,
    input  logic                          i_status_fine_lock,
    input  fault_count_t [FCNT_COUNT-1:0] i_cnt_fine,
    input  pulse_count_t                  i_cnt_gain_low,
    output logic                          o_req_valid,
    input  logic                          i_req_ready,
    output ind_req_t                      o_req_data,
    input  logic                          i_rsp_valid,
    input  ind_rsp_t                      i_rsp_data,
    input  logic                          i_rsp_not_ready,
    input  logic                          i_tab_msg_valid,
    input  tab_msg_t                      i_tab_msg,
    output logic                          o_tab_epoch
);

  localparam logic [6:0] BUILD_VERSION = 7'd1;
  localparam int FIELD_W = 64;
  localparam int STATUS_W = 6;
  localparam int SRESET_W = 2;
  localparam int IND_CMD_W = 2;
  localparam int IND_STATUS_W = 3;
  localparam chmask_t CHANNEL_MASK = chmask_t'((65'd1 << CHANNELS) - 1);

  // Status fields read through the latch
  localparam int L_AUTOMASK = 0;
  localparam int L_BCID = 1;
  localparam int L_EVENT_COUNT = 2;
  localparam int L_ORBIT = 3;
  localparam int L_REG_CRC = 4;
  localparam int L_TAB_CRC = 5;
  localparam int LATCHED = 6;

  localparam logic [7:0] LATCHED_ADDR[LATCHED] = '{
      GR_REG_AUTOMASK,
      GR_REG_BCID,
      GR_REG_EVENT_COUNT,
      GR_REG_ORBIT,
      GR_REG_REG_CRC,
      GR_REG_TAB_CRC
  };

  localparam int LATCHED_BYTES[LATCHED] = '{CH_MAX / 8, 2, 3, 2, SIG_W / 8, SIG_W / 8};
  localparam int CRC_CTRL_W = 2;
  localparam int CRC_STATUS_W = 3;

  typedef logic [FIELD_W-1:0] field_t;

  logic [7:0] chip_id_r;
  logic [6:0] address;

  // I2C target
  logic wr_valid;
  logic [7:0] wr_addr;
  logic [7:0] wr_data;
  logic rd_req;
  logic [7:0] rd_addr;
  logic [7:0] rd_data_r;
  logic bus_start;
  logic bus_stop;
  logic open;

  // Read path
  logic [7:0] regs_rd_data;
  logic counter_hit;
  logic [1:0] counter_offset;
  logic [31:0] counter_value;
  field_t latched_value[LATCHED];
  logic live_hit;
  logic [2:0] live_offset;
  field_t live_value;
  logic [7:0] plain_byte;
  logic [7:0] read_byte;
  field_t snapshot_r;
  logic snapshot_valid_r;

  // Write strobes
  logic write_sreset;
  logic write_ind_cmd;

  // Soft reset
  logic [SRESET_W-1:0] sreset_pending_r;
  logic sreq_bx_r;
  logic sreq_core_r;

  // Automatic mask clear
  chmask_t automask_clear_r;
  chmask_t automask_clear_nxt;

  // Indirect window
  logic [15:0] ind_addr;
  logic [63:0] ind_data;

  // Readback signatures and upset counts
  logic [CRC_CTRL_W-1:0] crc_ctrl;
  sig_t reg_crc_ref;
  sig_t tab_crc_ref;
  reg_image_t image;
  logic image_write;
  logic shadow_diff;
  logic ctrl_diff;
  logic shadow_err;
  logic shadow_err_new;
  sig_t reg_crc;
  sig_t tab_crc;
  logic [SIG_PASSES_W-1:0] reg_crc_passes;
  logic [SIG_PASSES_W-1:0] tab_crc_passes;
  logic [CRC_STATUS_W-1:0] crc_status;
  logic reg_fault_new;
  logic tab_fault_new;
  logic seu_reg;
  logic seu_shadow;
  logic seu_reg_r;
  logic seu_shadow_r;
  logic seu_reg_late_r;
  logic seu_shadow_late_r;
  logic [IND_CMD_W-1:0] ind_pending_r;
  logic ind_busy_r;
  logic ind_not_ready_r;
  logic ind_error_r;
  logic req_valid_r;
  ind_req_t req_data_r;
  logic launch;
  logic response;
  logic ind_data_load;
  logic [IND_STATUS_W-1:0] ind_status;
  logic [STATUS_W-1:0] status;

  // Sampled status
  ncol_t free_count_r;
  logic [AQ_LEVEL_W-1:0] aq_level_r;
  train_phase_e train_phase_r;

  // Register the strap pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chip_id_r <= '0;
    end else begin
      chip_id_r <= i_chip_id;
    end
  end

  assign address = {I2C_ADDR_BASE, chip_id_r[3:0]};

  gr_cfg_i2c #(
      .BUILD(BUILD)
  ) u_i2c (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_scl     (i_scl),
      .i_sda     (i_sda),
      .o_sda_oe  (o_sda_oe),
      .i_address (address),
      .o_wr_valid(wr_valid),
      .o_wr_addr (wr_addr),
      .o_wr_data (wr_data),
      .o_rd_req  (rd_req),
      .o_rd_addr (rd_addr),
      .i_rd_data (rd_data_r),
      .o_start   (bus_start),
      .o_stop    (bus_stop),
      .o_open    (open)
  );

  gr_cfg_regs #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_addr      (wr_addr),
      .i_wr_data      (wr_data),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (regs_rd_data),
      .i_ind_data_load(ind_data_load),
      .i_ind_data     (i_rsp_data.data),
      .i_open         (open),
      .i_boundary     (i_boundary),
      .o_bx_cfg       (o_bx_cfg),
      .o_core_cfg     (o_core_cfg),
      .o_cfg_load     (o_cfg_load),
      .o_direct       (o_direct),
      .o_tp_ctrl      (o_tp_ctrl),
      .o_ind_addr     (ind_addr),
      .o_ind_data     (ind_data),
      .o_crc_ctrl     (crc_ctrl),
      .o_reg_crc_ref  (reg_crc_ref),
      .o_tab_crc_ref  (tab_crc_ref),
      .o_image        (image),
      .o_image_write  (image_write),
      .o_shadow_diff  (shadow_diff),
      .o_ctrl_diff    (ctrl_diff),
      .o_seu_reg      (seu_reg),
      .o_seu_shadow   (seu_shadow)
  );

  gr_cfg_shadow_check u_shadow_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_addr    (wr_addr),
      .i_stop       (bus_stop),
      .i_cfg_load   (o_cfg_load),
      .i_shadow_diff(shadow_diff),
      .i_ctrl_diff  (ctrl_diff),
      .o_err        (shadow_err),
      .o_err_new    (shadow_err_new)
  );

  gr_cfg_sig u_sig (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_image         (image),
      .i_image_write   (image_write),
      .i_wr_valid      (wr_valid),
      .i_wr_addr       (wr_addr),
      .i_wr_data       (wr_data),
      .i_open          (open),
      .i_stop          (bus_stop),
      .i_crc_ctrl      (crc_ctrl),
      .i_reg_crc_ref   (reg_crc_ref),
      .i_tab_crc_ref   (tab_crc_ref),
      .i_tab_msg_valid (i_tab_msg_valid),
      .i_tab_msg       (i_tab_msg),
      .i_shadow_err    (shadow_err),
      .o_tab_epoch     (o_tab_epoch),
      .o_reg_crc       (reg_crc),
      .o_reg_crc_passes(reg_crc_passes),
      .o_tab_crc       (tab_crc),
      .o_tab_crc_passes(tab_crc_passes),
      .o_status        (crc_status),
      .o_reg_fault_new (reg_fault_new),
      .o_tab_fault_new (tab_fault_new)
  );

  // Count copy disagreements two flops after the copies
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seu_reg_r         <= 1'b0;
      seu_shadow_r      <= 1'b0;
      seu_reg_late_r    <= 1'b0;
      seu_shadow_late_r <= 1'b0;
    end else begin
      seu_reg_r         <= seu_reg;
      seu_shadow_r      <= seu_shadow;
      seu_reg_late_r    <= seu_reg_r;
      seu_shadow_late_r <= seu_shadow_r;
    end
  end

  gr_cfg_counters #(
      .BUILD(BUILD)
  ) u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_valid        (wr_valid),
      .i_wr_addr         (wr_addr),
      .i_rd_addr         (rd_addr),
      .o_rd_hit          (counter_hit),
      .o_rd_offset       (counter_offset),
      .o_rd_value        (counter_value),
      .i_cnt_sec         (i_cnt_sec),
      .i_cnt_ded         (i_cnt_ded),
      .i_cnt_blind       (i_cnt_blind),
      .i_cnt_overflow    (i_cnt_overflow),
      .i_cnt_veto        (i_cnt_veto),
      .i_cnt_automask_n  (i_cnt_automask_n),
      .i_cnt_timeout     (i_cnt_timeout),
      .i_cnt_stuck       (i_cnt_stuck),
      .i_cnt_truncated   (i_cnt_truncated),
      .i_cnt_wrong_phase (i_cnt_wrong_phase),
      .i_cnt_lost_valid  (i_cnt_lost_valid),
      .i_cnt_lost_count  (i_cnt_lost_count),
      .i_cnt_frame       (i_cnt_frame),
      .i_cnt_ped_stale   (i_cnt_ped_stale),
      .i_cnt_dropped_hits(i_cnt_dropped_hits),
      .i_cnt_tp_lost     (i_cnt_tp_lost),
      .i_cnt_tp_missing  (i_cnt_tp_missing),
      .i_cnt_fine        (i_cnt_fine),
      .i_cnt_gain_low    (i_cnt_gain_low),
      .i_cnt_seu_reg     (seu_reg_late_r),
      .i_cnt_seu_shadow  (seu_shadow_late_r),
      .i_cnt_shadow_err  (shadow_err_new),
      .i_cnt_reg_crc_err (reg_fault_new),
      .i_cnt_tab_crc_err (tab_fault_new)
  );

  // ---------------------------------------------------------------------------
  // Read path

  assign latched_value[L_AUTOMASK] = field_t'(i_automask & CHANNEL_MASK);
  assign latched_value[L_BCID] = field_t'(i_status_bcid);
  assign latched_value[L_EVENT_COUNT] = field_t'(i_status_evcount);
  assign latched_value[L_ORBIT] = field_t'(i_status_orbit);
  assign latched_value[L_REG_CRC] = field_t'(reg_crc);
  assign latched_value[L_TAB_CRC] = field_t'(tab_crc);

  // Find the multi-byte status field or counter holding the read address
  always_comb begin
    live_hit    = counter_hit;
    live_offset = 3'(counter_offset);
    live_value  = field_t'(counter_value);
    for (int field = 0; field < LATCHED; field++) begin
      if (rd_addr >= LATCHED_ADDR[field] && rd_addr < 8'(LATCHED_ADDR[field] + LATCHED_BYTES[field])) begin
        live_hit    = 1'b1;
        live_offset = 3'(rd_addr - LATCHED_ADDR[field]);
        live_value  = latched_value[field];
      end
    end
  end

  // Sample the queue, column and phase status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r  <= '0;
      aq_level_r    <= '0;
      train_phase_r <= PHASE_IDLE;
    end else begin
      free_count_r  <= i_free_count;
      aq_level_r    <= i_aq_level;
      train_phase_r <= (BUILD == BUILD_TRAIN) ? i_train_phase : PHASE_IDLE;
    end
  end

  assign ind_status = {ind_error_r, ind_not_ready_r, ind_busy_r};
  assign status = {
    (BUILD == BUILD_CONT) && i_status_fine_lock,
    i_status_train,
    i_core_in_reset,
    i_status_sreset,
    i_status_busy,
    i_status_running
  };

  // Single-byte registers
  always_comb begin
    plain_byte = regs_rd_data;
    case (rd_addr)
      GR_REG_CHIP_ID: plain_byte = chip_id_r;
      GR_REG_BUILD_INFO: plain_byte = {BUILD == BUILD_TRAIN, BUILD_VERSION};
      GR_REG_IND_STATUS: plain_byte = 8'(ind_status);
      GR_REG_STATUS: plain_byte = 8'(status);
      GR_REG_FREE_COLUMNS: plain_byte = 8'(free_count_r);
      GR_REG_AQ_LEVEL: plain_byte = 8'(aq_level_r);
      GR_REG_TRAIN_PHASE: plain_byte = 8'(train_phase_r);
      GR_REG_CRC_STATUS: plain_byte = 8'(crc_status);
      GR_REG_REG_CRC_PASSES: plain_byte = reg_crc_passes;
      GR_REG_TAB_CRC_PASSES: plain_byte = tab_crc_passes;
      default: ;
    endcase
  end

  // Higher bytes of a field come from the value latched at its lowest byte
  always_comb begin
    read_byte = plain_byte;
    if (live_hit) begin
      if (live_offset != '0 && snapshot_valid_r) begin
        read_byte = snapshot_r[8*live_offset+:8];
      end else begin
        read_byte = live_value[8*live_offset+:8];
      end
    end
  end

  // The latch holds for one read; any START or STOP drops it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r        <= '0;
      snapshot_r       <= '0;
      snapshot_valid_r <= 1'b0;
    end else begin
      if (rd_req) begin
        rd_data_r <= read_byte;
      end
      if (bus_start || bus_stop) begin
        snapshot_valid_r <= 1'b0;
      end else if (rd_req && live_hit && live_offset == '0) begin
        snapshot_r       <= live_value;
        snapshot_valid_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-only actions

  assign write_sreset  = wr_valid && wr_addr == GR_REG_SOFT_RESET;
  assign write_ind_cmd = wr_valid && wr_addr == GR_REG_IND_CMD;

  // Clear the automatic masks written with 1
  always_comb begin
    automask_clear_nxt = '0;
    for (int index = 0; index < CH_MAX / 8; index++) begin
      if (wr_valid && wr_addr == 8'(GR_REG_AUTOMASK + index)) begin
        automask_clear_nxt[8*index+:8] = wr_data;
      end
    end
    automask_clear_nxt &= CHANNEL_MASK;
  end

  // Collect soft-reset bits and request them after the STOP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sreset_pending_r <= '0;
      sreq_bx_r        <= 1'b0;
      sreq_core_r      <= 1'b0;
      automask_clear_r <= '0;
    end else begin
      sreq_bx_r        <= bus_stop && sreset_pending_r[SOFT_RESET_BX];
      sreq_core_r      <= bus_stop && sreset_pending_r[SOFT_RESET_CORE];
      automask_clear_r <= automask_clear_nxt;
      if (bus_stop) begin
        sreset_pending_r <= '0;
      end else if (write_sreset) begin
        sreset_pending_r <= sreset_pending_r | wr_data[SRESET_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Indirect window

  // Launch a pending command after the STOP; one written while busy is dropped
  assign launch = bus_stop && ind_pending_r != '0;
  assign response = i_rsp_valid && ind_busy_r;
  assign ind_data_load = response && !i_rsp_not_ready && !i_rsp_data.error && !req_data_r.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ind_pending_r   <= '0;
      ind_busy_r      <= 1'b0;
      ind_not_ready_r <= 1'b0;
      ind_error_r     <= 1'b0;
      req_valid_r     <= 1'b0;
      req_data_r      <= '0;
    end else begin
      if (bus_stop) begin
        ind_pending_r <= '0;
      end else if (write_ind_cmd && !ind_busy_r) begin
        ind_pending_r <= ind_pending_r | wr_data[IND_CMD_W-1:0];
      end

      if (launch) begin
        // A read wins when both bits are set
        ind_busy_r        <= 1'b1;
        ind_not_ready_r   <= 1'b0;
        ind_error_r       <= 1'b0;
        req_valid_r       <= 1'b1;
        req_data_r.write  <= !ind_pending_r[IND_CMD_READ];
        req_data_r.target <= ind_target_e'(ind_addr[15:12]);
        req_data_r.index  <= ind_addr[11:0];
        req_data_r.data   <= ind_data;
      end else begin
        if (req_valid_r && i_req_ready) begin
          req_valid_r <= 1'b0;
        end
        if (response) begin
          ind_busy_r      <= 1'b0;
          ind_not_ready_r <= i_rsp_not_ready;
          ind_error_r     <= !i_rsp_not_ready && i_rsp_data.error;
        end
      end
    end
  end

  assign o_automask_clear = automask_clear_r;
  assign o_sreq_bx        = sreq_bx_r;
  assign o_sreq_core      = sreq_core_r;
  assign o_req_valid      = req_valid_r;
  assign o_req_data       = req_data_r;

`ifndef SYNTHESIS

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req_data
  ));

  a_req_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> ind_busy_r);

  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !ind_busy_r);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> ind_busy_r && !o_req_valid);

  a_sreq_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sreq_bx || o_sreq_core |-> $past(
      bus_stop
  ));

  a_sreq_outside_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sreq_bx || o_sreq_core |-> !open);

  // Upsets are counted two flops after the copies
  a_seu_two_flops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 2
  ) |-> seu_reg_late_r == $past(
      seu_reg, 2
  ) && seu_shadow_late_r == $past(
      seu_shadow, 2
  ));

  a_automask_clear_channels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_automask_clear & ~CHANNEL_MASK) == '0);

`endif

endmodule
