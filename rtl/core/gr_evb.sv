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
    input  logic i_drop,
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

  // Users of the one-port RAM in this cycle
  logic port_read;
  logic port_write;

  if (BUILD == BUILD_CONT) begin : g_cont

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

    // Only the train map is dropped by the chain
    logic unused_drop;
    assign unused_drop = i_drop;

    // Build events into the derandomizer
    gr_evb_writer #(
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

    assign port_read  = rd_take;
    assign port_write = wr_req;

  end else begin : g_train

    localparam int MAP_DEPTH = CHANNELS * COLUMNS + COLUMNS;
    localparam int MAP_ADDR_W = $clog2(MAP_DEPTH);
    localparam int MAP_W = 2 + 2 * CODE_W;

    // Writer side
    logic map_busy;
    logic wr_req;
    logic [MAP_ADDR_W-1:0] wr_addr;
    logic [MAP_W-1:0] wr_data;
    logic map_done;
    logic [CHAIN_NCOL_W-1:0] map_ncol;
    chain_header_t map_header;
    chain_eoe_t map_eoe;
    logic [COLUMNS-1:0][CHANNELS-1:0] map_written;
    gain_mode_e map_mode;

    // Read side
    logic rd_take;
    logic [MAP_ADDR_W-1:0] rd_addr;
    logic [MAP_W-1:0] rd_data;

    // Map port
    logic ram_en_r;
    logic ram_we_r;
    logic [MAP_ADDR_W-1:0] ram_addr_r;
    logic [MAP_W-1:0] ram_wdata_r;
    logic room_r;

    // Write the train map as the columns arrive
    gr_evb_map_writer #(
        .CHANNELS(CHANNELS),
        .COLUMNS (COLUMNS)
    ) u_map_writer (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_abort    (i_abort),
        .i_c_valid  (i_c_valid),
        .o_c_ready  (o_c_ready),
        .i_c_data   (i_c_data),
        .i_map_busy (map_busy),
        .o_wr_req   (wr_req),
        .o_wr_addr  (wr_addr),
        .o_wr_data  (wr_data),
        .o_map_done (map_done),
        .o_ncol     (map_ncol),
        .o_header   (map_header),
        .o_eoe      (map_eoe),
        .o_written  (map_written),
        .o_gain_mode(map_mode),
        .o_r_valid  (o_r_valid),
        .i_r_ready  (i_r_ready),
        .o_r_data   (o_r_data)
    );

    // Stream the complete map to the uplink FIFO
    gr_evb_map_reader #(
        .CHANNELS(CHANNELS),
        .COLUMNS (COLUMNS)
    ) u_map_reader (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_abort    (i_abort),
        .i_drop     (i_drop),
        .i_start    (map_done),
        .i_ncol     (map_ncol),
        .i_header   (map_header),
        .i_eoe      (map_eoe),
        .i_written  (map_written),
        .i_gain_mode(map_mode),
        .o_busy     (map_busy),
        .o_rd_take  (rd_take),
        .o_rd_addr  (rd_addr),
        .i_rd_data  (rd_data),
        .o_u_valid  (o_u_valid),
        .i_u_ready  (i_u_ready),
        .o_u_data   (o_u_data)
    );

    // Writer and reader hold the port in turn, never in the same map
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

    // Train map: channel slots by capture index, then one BCID word per column
    gr_ram_sp #(
        .WIDTH(MAP_W),
        .DEPTH(MAP_DEPTH)
    ) u_map (
        .i_clk  (i_clk),
        .i_en   (ram_en_r),
        .i_we   (ram_we_r),
        .i_addr (ram_addr_r),
        .i_wdata(ram_wdata_r),
        .o_rdata(rd_data)
    );

    // Leave room for every column, so conversion never waits for the map
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        room_r <= 1'b0;
      end else begin
        room_r <= 1'b1;
      end
    end

    assign o_room = room_r;
    assign o_derand_hw = 1'b0;
    assign o_evt_built = map_done;
    assign o_evt_truncated = 1'b0;

    assign port_read = rd_take;
    assign port_write = wr_req;

  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (CHANNELS > CH_MAX || COLUMNS > COL_MAX) $fatal(1, "gr_evb: CHANNELS or COLUMNS too large");
  end

  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(port_read && port_write))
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
