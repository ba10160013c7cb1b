// Trigger-primitive link settings

module gr_cfg_tp_ctrl
  import gr_pkg::*;
#(
    parameter  build_e BUILD         = BUILD_CONT,
    localparam int     TP_CTRL_BYTES = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_wr_valid,
    input  logic     [                7:0] i_wr_addr,
    input  logic     [                7:0] i_wr_data,
    input  logic                           i_load,
    output tp_ctrl_t                       o_tp_ctrl,
    output logic     [8*TP_CTRL_BYTES-1:0] o_stored,
    output logic                           o_shadow_diff,
    output logic                           o_field_disagree,
    output logic                           o_shadow_disagree
);

  // The register exists in the continuous build only
  if (BUILD == BUILD_CONT) begin : g_tp_ctrl
    localparam int TP_CTRL_W = 14;
    localparam logic [TP_CTRL_W-1:0] TP_CTRL_FIELD_RESET = {
      TP_CTRL_RESET.latency, 7'd0, TP_CTRL_RESET.enable
    };

    logic [TP_CTRL_W-1:0] field;
    logic [8*TP_CTRL_BYTES-1:0] stored;
    logic [8*TP_CTRL_BYTES-1:0] merged;
    logic written;
    logic unused_high;
    tp_ctrl_t next;
    tp_ctrl_t shadow;

    assign stored = (8 * TP_CTRL_BYTES)'(field);

    // Merge a written byte
    always_comb begin
      merged  = stored;
      written = 1'b0;
      for (int index = 0; index < TP_CTRL_BYTES; index++) begin
        if (i_wr_valid && i_wr_addr == 8'(GR_REG_TP_CTRL + index)) begin
          merged[8*index+:8] = i_wr_data;
          written = 1'b1;
        end
      end
    end

    assign unused_high = ^merged[8*TP_CTRL_BYTES-1:TP_CTRL_W];

    gr_cfg_tmr #(
        .WIDTH      (TP_CTRL_W),
        .RESET_VALUE(TP_CTRL_FIELD_RESET)
    ) u_tp_field (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (written),
        .i_d       (merged[TP_CTRL_W-1:0]),
        .o_q       (field),
        .o_disagree(o_field_disagree)
    );

    // Clamp the latency on its way into the shadow
    always_comb begin
      next.enable  = field[TP_CTRL_ENABLE];
      next.latency = field[TP_CTRL_LATENCY_LSB+:TP_LAT_W];
      if (next.latency < tp_lat_t'(TP_LAT_MIN)) next.latency = tp_lat_t'(TP_LAT_MIN);
    end

    gr_cfg_tmr #(
        .WIDTH      ($bits(tp_ctrl_t)),
        .RESET_VALUE(TP_CTRL_RESET)
    ) u_tp_shadow (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_load    (i_load),
        .i_d       (next),
        .o_q       (shadow),
        .o_disagree(o_shadow_disagree)
    );

    // Hand the link the value it will have in the next bunch, because its
    // registered word must already follow a boundary in that bunch
    assign o_tp_ctrl     = i_load ? next : shadow;
    assign o_stored      = stored;
    assign o_shadow_diff = next != shadow;
  end else begin : g_no_tp_ctrl
    logic unused_write;

    assign o_tp_ctrl         = TP_CTRL_RESET;
    assign o_stored          = '0;
    assign o_shadow_diff     = 1'b0;
    assign o_field_disagree  = 1'b0;
    assign o_shadow_disagree = 1'b0;
    assign unused_write      = i_wr_valid ^ (^i_wr_addr) ^ (^i_wr_data) ^ i_load;
  end

`ifndef SYNTHESIS

  a_tp_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tp_ctrl.latency >= tp_lat_t'(TP_LAT_MIN));

`endif

endmodule
