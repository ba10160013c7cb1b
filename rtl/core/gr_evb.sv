// Event builder

module gr_evb
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = 64,
    parameter int COLUMNS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Core stream from gr_ped
    input  logic      i_c_valid,
    output logic      o_c_ready,
    input  core_ent_t i_c_data,

    input  logic i_abort,
    output logic o_room,

    // Return FIFO
    output logic o_r_valid,
    input  logic i_r_ready,
    output ret_t o_r_data,

    // Uplink FIFO
    output logic o_u_valid,
    input  logic i_u_ready,
    output upw_t o_u_data,

    output logic o_derand_hw,
    output logic o_evt_built,
    output logic o_evt_truncated
);

  localparam int ADDR_W = $clog2(DERAND_DEPTH);

  // Write side
  logic slot_free;
  logic wr_req;
  logic [ADDR_W-1:0] wr_addr;
  upw_t wr_data;
  logic [ADDR_W:0] commit_ptr;

  // Read side
  logic rd_take;
  logic [ADDR_W-1:0] rd_addr;
  upw_t rd_data;

  // Derandomizer port
  logic ram_en_r;
  logic ram_we_r;
  logic [ADDR_W-1:0] ram_addr_r;
  upw_t ram_wdata_r;

  // Build events into the derandomizer
  gr_evb_writer #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS),
      .DEPTH   (DERAND_DEPTH)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (i_abort),
      .i_c_valid      (i_c_valid),
      .o_c_ready      (o_c_ready),
      .i_c_data       (i_c_data),
      .i_slot_free    (slot_free),
      .o_wr_req       (wr_req),
      .o_wr_addr      (wr_addr),
      .o_wr_data      (wr_data),
      .i_rd_issue     (rd_take),
      .o_commit_ptr   (commit_ptr),
      .o_r_valid      (o_r_valid),
      .i_r_ready      (i_r_ready),
      .o_r_data       (o_r_data),
      .o_room         (o_room),
      .o_derand_hw    (o_derand_hw),
      .o_evt_built    (o_evt_built),
      .o_evt_truncated(o_evt_truncated)
  );

  // Move complete events to the uplink FIFO
  gr_evb_reader #(
      .DEPTH(DERAND_DEPTH)
  ) u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_commit_ptr(commit_ptr),
      .o_rd_take   (rd_take),
      .o_rd_addr   (rd_addr),
      .i_rd_data   (rd_data),
      .o_u_valid   (o_u_valid),
      .i_u_ready   (i_u_ready),
      .o_u_data    (o_u_data)
  );

  // Give the port to the reader on its cycles, else to the writer
  assign slot_free = !rd_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      ram_en_r <= rd_take || wr_req;
      ram_we_r <= wr_req;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_addr_r  <= rd_take ? rd_addr : wr_addr;
    ram_wdata_r <= wr_data;
  end

  // Derandomizer: start and end flags above the data word
  gr_ram_sp #(
      .WIDTH(UPW_W),
      .DEPTH(DERAND_DEPTH)
  ) u_derand (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_we_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(rd_data)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (CHANNELS > CH_MAX || COLUMNS > COL_MAX) $fatal(1, "gr_evb: CHANNELS or COLUMNS too large");
  end

  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_take && wr_req))
  else $error("gr_evb: reader and writer on the port in one cycle");

  a_uplink_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_u_valid && !i_u_ready) |=> (o_u_valid && $stable(
      o_u_data
  )))
  else $error("gr_evb: uplink word dropped before it was taken");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_c_ready, o_room, o_r_valid, o_u_valid, o_derand_hw, o_evt_built}
  ))
  else $error("gr_evb: control output unknown");
`endif

endmodule
