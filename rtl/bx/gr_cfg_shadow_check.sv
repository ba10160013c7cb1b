// Shadows against the register file

module gr_cfg_shadow_check
  import gr_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_wr_valid,
    input  logic [7:0] i_wr_addr,
    input  logic       i_stop,
    input  logic       i_cfg_load,
    input  logic       i_shadow_diff,
    input  logic       i_ctrl_diff,
    output logic       o_err,
    output logic       o_err_new
);

  logic shadowed_write;
  logic ctrl_write;
  logic shadow_window_r;
  logic ctrl_window_r;
  logic err;
  logic err_r;
  logic err_prev_r;

  // Registers marked shadow or config, and CTRL
  function automatic logic is_shadowed(logic [7:0] address);
    return address inside {[GR_REG_LATENCY : GR_REG_TRIG_CTRL],
                           [GR_REG_RATE_WINDOW : GR_REG_AQ_HIGH_WATER],
                           [GR_REG_CH_MASK : GR_REG_CH_MASK + 8'(CH_MAX / 8 - 1)],
                           [GR_REG_RESOLUTION : GR_REG_TP_CTRL + 8'd1],
                           GR_REG_FINE_CTRL,
                           [GR_REG_GAIN_CTRL : GR_REG_GAIN_CTRL + 8'd1]};
  endfunction

  assign shadowed_write = i_wr_valid && is_shadowed(i_wr_addr);
  assign ctrl_write = i_wr_valid && i_wr_addr == GR_REG_CTRL;

  // Leave the shadows alone from a written byte to the next boundary load, and
  // the applied CTRL to the end of the transaction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_window_r <= 1'b0;
      ctrl_window_r   <= 1'b0;
    end else begin
      if (shadowed_write) begin
        shadow_window_r <= 1'b1;
      end else if (i_cfg_load) begin
        shadow_window_r <= 1'b0;
      end
      if (ctrl_write) begin
        ctrl_window_r <= 1'b1;
      end else if (i_stop) begin
        ctrl_window_r <= 1'b0;
      end
    end
  end

  assign err = (i_shadow_diff && !shadow_window_r) || (i_ctrl_diff && !ctrl_window_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r      <= 1'b0;
      err_prev_r <= 1'b0;
    end else begin
      err_r      <= err;
      err_prev_r <= err_r;
    end
  end

  assign o_err     = err_r;
  assign o_err_new = err_r && !err_prev_r;

`ifndef SYNTHESIS

  a_no_err_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err |-> $past(
      i_shadow_diff && !shadow_window_r || i_ctrl_diff && !ctrl_window_r
  ));

  a_ctrl_window_in_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_stop) |-> !ctrl_window_r);

  a_count_on_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_new |-> o_err && !err_prev_r);

`endif

endmodule
