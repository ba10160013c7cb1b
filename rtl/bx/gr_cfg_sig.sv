// Readback signatures and their checks

module gr_cfg_sig
  import gr_pkg::*;
#(
    localparam int CRC_CTRL_W   = 2,
    localparam int CRC_STATUS_W = 3
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  reg_image_t                    i_image,
    input  logic                          i_image_write,
    input  logic                          i_wr_valid,
    input  logic       [             7:0] i_wr_addr,
    input  logic       [             7:0] i_wr_data,
    input  logic                          i_open,
    input  logic                          i_stop,
    input  logic       [  CRC_CTRL_W-1:0] i_crc_ctrl,
    input  sig_t                          i_reg_crc_ref,
    input  sig_t                          i_tab_crc_ref,
    input  logic                          i_tab_msg_valid,
    input  tab_msg_t                      i_tab_msg,
    input  logic                          i_shadow_err,
    output logic                          o_tab_epoch,
    output sig_t                          o_reg_crc,
    output logic       [SIG_PASSES_W-1:0] o_reg_crc_passes,
    output sig_t                          o_tab_crc,
    output logic       [SIG_PASSES_W-1:0] o_tab_crc_passes,
    output logic       [CRC_STATUS_W-1:0] o_status,
    output logic                          o_reg_fault_new,
    output logic                          o_tab_fault_new
);

  localparam int WALK_W = $clog2(REG_IMAGE_BYTES);
  localparam logic [WALK_W-1:0] LAST_BYTE = WALK_W'(REG_IMAGE_BYTES - 1);
  localparam int SIG_BYTES = SIG_W / 8;

  // Register walker
  logic [WALK_W-1:0] walk_r;
  logic [WALK_W-1:0] walk_nxt;
  sig_t state_r;
  sig_t state_nxt;
  logic hold_r;
  logic hold_nxt;
  logic fresh_r;
  sig_t folded;
  logic pass_end;
  logic pass_start_next;
  sig_t reg_crc_r;
  logic [SIG_PASSES_W-1:0] reg_passes_r;

  // Table results
  logic tab_result;
  logic tab_report;
  sig_t tab_crc_r;
  logic [SIG_PASSES_W-1:0] tab_passes_r;
  logic epoch_r;

  // Compares
  logic [CRC_CTRL_W-1:0] enable_r;
  logic [CRC_CTRL_W-1:0] ref_write;
  logic [CRC_CTRL_W-1:0] ref_written_r;
  logic [CRC_CTRL_W-1:0] resume;
  logic reg_fault;
  logic tab_fault;

  // Status
  logic [CRC_STATUS_W-1:0] status_r;
  logic [CRC_STATUS_W-1:0] status_set;
  logic [CRC_STATUS_W-1:0] status_clear;
  logic unused_wr_data;

  // ---------------------------------------------------------------------------
  // Register walker

  assign folded   = sig_byte(state_r, i_image[walk_r]);
  assign pass_end = !hold_r && !i_image_write && walk_r == LAST_BYTE;

  // Step one byte; a write into the image holds the walker at byte 0 until the STOP
  always_comb begin
    walk_nxt  = walk_r + 1'b1;
    state_nxt = folded;
    hold_nxt  = i_image_write || (hold_r && !i_stop);
    if (i_image_write || hold_r || walk_r >= LAST_BYTE) begin
      walk_nxt  = '0;
      state_nxt = SIG_INIT;
    end
  end

  assign pass_start_next = walk_nxt == '0 && !hold_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r       <= '0;
      state_r      <= SIG_INIT;
      hold_r       <= 1'b0;
      fresh_r      <= 1'b0;
      reg_crc_r    <= '0;
      reg_passes_r <= '0;
    end else begin
      walk_r  <= walk_nxt;
      state_r <= state_nxt;
      hold_r  <= hold_nxt;

      // Mark a pass that starts after the resume of the register compare
      if (pass_start_next) begin
        fresh_r <= 1'b1;
      end else if (resume[CRC_CTRL_REG_CHECK]) begin
        fresh_r <= 1'b0;
      end

      if (pass_end) begin
        reg_crc_r    <= ~folded;
        reg_passes_r <= reg_passes_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table results

  assign tab_result = i_tab_msg_valid && !i_tab_msg.write;
  assign tab_report = i_tab_msg_valid && i_tab_msg.write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_crc_r    <= '0;
      tab_passes_r <= '0;
      epoch_r      <= 1'b0;
    end else begin
      if (tab_result) begin
        tab_crc_r    <= i_tab_msg.signature;
        tab_passes_r <= tab_passes_r + 1'b1;
      end

      // Ask for a new table pass when the table compare resumes
      if (resume[CRC_CTRL_TAB_CHECK]) begin
        epoch_r <= !epoch_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compares

  // Find reference bytes written in this transaction
  always_comb begin
    ref_write = '0;
    for (int index = 0; index < SIG_BYTES; index++) begin
      if (i_wr_valid && i_wr_addr == 8'(GR_REG_REG_CRC_REF + index)) begin
        ref_write[CRC_CTRL_REG_CHECK] = 1'b1;
      end
      if (i_wr_valid && i_wr_addr == 8'(GR_REG_TAB_CRC_REF + index)) begin
        ref_write[CRC_CTRL_TAB_CHECK] = 1'b1;
      end
    end
  end

  // Resume after a reference write, or when an enable is set, at the STOP
  assign resume = ({CRC_CTRL_W{i_stop}} & ref_written_r) | ({CRC_CTRL_W{!i_open}} & i_crc_ctrl & ~enable_r);

  // Apply the enables only outside a transaction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= '0;
      ref_written_r <= '0;
    end else begin
      if (!i_open) begin
        enable_r <= i_crc_ctrl;
      end
      if (i_stop) begin
        ref_written_r <= '0;
      end else begin
        ref_written_r <= ref_written_r | ref_write;
      end
    end
  end

  // A reference being written is torn, so its compare waits for the STOP
  gr_cfg_sig_compare u_reg_compare (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (enable_r[CRC_CTRL_REG_CHECK]),
      .i_suspend       (i_image_write || ref_write[CRC_CTRL_REG_CHECK]),
      .i_resume        (resume[CRC_CTRL_REG_CHECK]),
      .i_result_valid  (pass_end),
      .i_result_current(fresh_r),
      .i_result        (~folded),
      .i_reference     (i_reg_crc_ref),
      .o_fault         (reg_fault),
      .o_fault_new     (o_reg_fault_new)
  );

  gr_cfg_sig_compare u_tab_compare (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (enable_r[CRC_CTRL_TAB_CHECK]),
      .i_suspend       (tab_report || ref_write[CRC_CTRL_TAB_CHECK]),
      .i_resume        (resume[CRC_CTRL_TAB_CHECK]),
      .i_result_valid  (tab_result),
      .i_result_current(i_tab_msg.epoch == epoch_r),
      .i_result        (i_tab_msg.signature),
      .i_reference     (i_tab_crc_ref),
      .o_fault         (tab_fault),
      .o_fault_new     (o_tab_fault_new)
  );

  // ---------------------------------------------------------------------------
  // Status, cleared by writing 1; a set in the same cycle wins

  always_comb begin
    status_set = '0;
    status_set[CRC_STATUS_REG_CRC_ERR] = reg_fault;
    status_set[CRC_STATUS_TAB_CRC_ERR] = tab_fault;
    status_set[CRC_STATUS_SHADOW_ERR] = i_shadow_err;
  end

  assign status_clear = (i_wr_valid && i_wr_addr == GR_REG_CRC_STATUS) ? i_wr_data[CRC_STATUS_W-1:0] : '0;
  assign unused_wr_data = ^i_wr_data[7:CRC_STATUS_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~status_clear) | status_set;
    end
  end

  assign o_tab_epoch      = epoch_r;
  assign o_reg_crc        = reg_crc_r;
  assign o_reg_crc_passes = reg_passes_r;
  assign o_tab_crc        = tab_crc_r;
  assign o_tab_crc_passes = tab_passes_r;
  assign o_status         = status_r;

`ifndef SYNTHESIS

  // Bytes in table order, one per bunch clock, 40 to a pass
  a_walk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r <= LAST_BYTE);

  a_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && walk_r != '0 |-> walk_r == $past(
      walk_r
  ) + 1'b1 && !$past(
      hold_r
  ));

  a_pass_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_end |=> walk_r == '0);

  a_hold_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> walk_r == '0 && state_r == SIG_INIT);

  // One result per pass and per table message
  a_reg_pass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> reg_passes_r == $past(
      reg_passes_r
  ) + SIG_PASSES_W'($past(
      pass_end
  )));

  a_tab_pass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> tab_passes_r == $past(
      tab_passes_r
  ) + SIG_PASSES_W'($past(
      tab_result
  )));

  a_discard_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_image_write || hold_r |-> !pass_end);

  a_resume_at_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume != '0 |-> !i_open);

  a_epoch_at_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      epoch_r
  ) |-> $past(
      resume[CRC_CTRL_TAB_CHECK]
  ));

  // Status bits: a set wins over a clear, a clear alone clears
  a_status_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |status_set |=> (status_r & $past(
      status_set
  )) == $past(
      status_set
  ));

  a_status_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |status_clear |=> (status_r & $past(
      status_clear & ~status_set
  )) == '0);

  a_status_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      |status_clear
  ) |-> (status_r & $past(
      status_r
  )) == $past(
      status_r
  ));

`endif

endmodule
