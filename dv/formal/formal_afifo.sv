// Asynchronous FIFO proof harness

module formal_afifo #(
    parameter int WIDTH = 3,
    parameter int DEPTH_LOG2 = 2,
    parameter bit BX_WRITES = 1'b1
) (
    input logic i_gclk,
    input logic i_wclk,
    input logic i_rclk,
    input logic i_quiesce,
    input logic i_core_clear,
    input logic i_bx_clear,
    input logic i_core_stop,
    input logic i_w_valid,
    input logic i_r_ready
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int COUNT_W = WIDTH + 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [DEPTH_LOG2:0] ptr_t;

  logic rst_n;
  logic sample;
  logic [1:0] wedges_r = '0;
  logic [1:0] redges_r = '0;
  logic [1:0] wclear_edges_r;
  logic [1:0] rclear_edges_r;
  logic [1:0] core_clear_edges;
  logic [1:0] bx_clear_edges;

  logic wclr;
  logic rclr;
  logic wstop;
  logic rstop;
  logic w_ready;
  logic r_valid;
  logic [WIDTH-1:0] r_data;
  logic [DEPTH_LOG2:0] w_level;
  logic [DEPTH_LOG2:0] r_level;

  logic write;
  logic read;
  logic stale;
  logic checking;
  count_t write_count_r;
  count_t read_count_r;
  count_t stored;
  ptr_t write_ptr;
  ptr_t read_ptr;
  ptr_t write_ptr_past_r;
  ptr_t read_ptr_past_r;
  logic write_run_past_r;
  logic read_run_past_r;
  logic write_steady;
  logic read_steady;

  logic quiesce_past;
  logic core_clear_past;
  logic bx_clear_past;

  // Hold both sides in reset until each clock has ticked twice
  always_ff @(posedge i_wclk) if (wedges_r != 2'd3) wedges_r <= wedges_r + 2'd1;
  always_ff @(posedge i_rclk) if (redges_r != 2'd3) redges_r <= redges_r + 2'd1;

  assign rst_n = (wedges_r >= 2'd2) && (redges_r >= 2'd2);

  // Place the bunch side on the write or the read side, stopped at quiesce
  assign wclr  = BX_WRITES ? i_bx_clear : i_core_clear;
  assign rclr  = BX_WRITES ? i_core_clear : i_bx_clear;
  assign wstop = BX_WRITES ? i_quiesce : i_core_stop;
  assign rstop = BX_WRITES ? i_core_stop : i_quiesce;

  // Count the edges each side sees in clear
  always_ff @(posedge i_wclk) begin
    if (!wclr) wclear_edges_r <= '0;
    else if (wclear_edges_r != 2'd3) wclear_edges_r <= wclear_edges_r + 2'd1;
  end

  always_ff @(posedge i_rclk) begin
    if (!rclr) rclear_edges_r <= '0;
    else if (rclear_edges_r != 2'd3) rclear_edges_r <= rclear_edges_r + 2'd1;
  end

  assign core_clear_edges = BX_WRITES ? rclear_edges_r : wclear_edges_r;
  assign bx_clear_edges   = BX_WRITES ? wclear_edges_r : rclear_edges_r;

  gr_afifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_fifo (
      .i_wclk   (i_wclk),
      .i_wrst_n (rst_n),
      .i_wclr   (wclr),
      .i_wstop  (wstop),
      .i_w_valid(i_w_valid),
      .o_w_ready(w_ready),
      .i_w_data (write_count_r[WIDTH-1:0]),
      .o_w_level(w_level),
      .i_rclk   (i_rclk),
      .i_rrst_n (rst_n),
      .i_rclr   (rclr),
      .i_rstop  (rstop),
      .o_r_valid(r_valid),
      .i_r_ready(i_r_ready),
      .o_r_data (r_data),
      .o_r_level(r_level)
  );

  // Tag each entry with the number of writes since the clear
  assign write = i_w_valid && w_ready;
  assign read  = r_valid && i_r_ready;

  always_ff @(posedge i_wclk) begin
    if (!rst_n || wclr) write_count_r <= '0;
    else if (write) write_count_r <= write_count_r + count_t'(1);
  end

  always_ff @(posedge i_rclk) begin
    if (!rst_n || rclr) read_count_r <= '0;
    else if (read) read_count_r <= read_count_r + count_t'(1);
  end

  // Compare the two counts except between the core clear and the bunch clear
  assign stored   = write_count_r - read_count_r;
  assign stale    = i_core_clear && !(i_bx_clear && bx_clear_edges != '0);
  assign checking = rst_n && !stale;

  // Keep the pointers of the last edge
  assign write_ptr = u_fifo.write_bin_r;
  assign read_ptr  = u_fifo.read_bin_r;

  always_ff @(posedge i_wclk) begin
    write_ptr_past_r <= write_ptr;
    write_run_past_r <= rst_n && !wclr;
  end

  always_ff @(posedge i_rclk) begin
    read_ptr_past_r <= read_ptr;
    read_run_past_r <= rst_n && !rclr;
  end

  assign write_steady = rst_n && !wclr && write_run_past_r;
  assign read_steady  = rst_n && !rclr && read_run_past_r;

  // Keep the previous step, on the fast clock in the simulator
`ifdef FORMAL
  formal_past u_quiesce_past (
      .i_d(i_quiesce),
      .o_q(quiesce_past)
  );

  formal_past u_core_clear_past (
      .i_d(i_core_clear),
      .o_q(core_clear_past)
  );

  formal_past u_bx_clear_past (
      .i_d(i_bx_clear),
      .o_q(bx_clear_past)
  );

  // Order the clears as the soft-reset handshake does
  always_comb begin
    if (i_core_clear || i_bx_clear) assume (i_quiesce);
    if (i_core_clear && !core_clear_past) assume (!i_bx_clear);
    if (i_bx_clear && !bx_clear_past) assume (i_core_clear && core_clear_edges != '0);
    if (core_clear_past && !i_core_clear) assume (i_bx_clear && bx_clear_edges != '0);
    if (bx_clear_past && !i_bx_clear) assume (!i_core_clear);
  end
`else
  always_ff @(posedge i_gclk) begin
    {quiesce_past, core_clear_past, bx_clear_past} <= {i_quiesce, i_core_clear, i_bx_clear};
  end
`endif

  // Check every step in the proof, and in the simulator only while the fast clock is low
  // because the stimulus and the state are out of step in its high half.
`ifdef FORMAL
  assign sample = 1'b1;
`else
  assign sample = !i_gclk;
`endif

  // Check order, loss and duplication against the tags
  always_comb begin
    if (checking && sample) begin
      p_order : assert final (!read || r_data == read_count_r[WIDTH-1:0]);
      p_no_read_empty : assert final (!read || stored != '0);
      p_no_write_full : assert final (!write || stored < count_t'(DEPTH));
      p_stored_bound : assert final (stored <= count_t'(DEPTH));
      p_level_bound : assert final (w_level <= DEPTH && r_level <= DEPTH);
    end
    if (sample && rst_n && !wclr) p_write_count : assert final (write_ptr == ptr_t'(write_count_r));
    if (sample && rst_n && !rclr) p_read_count : assert final (read_ptr == ptr_t'(read_count_r));
    if (sample && write_steady)
      p_write_forward : assert final (ptr_t'(write_ptr - write_ptr_past_r) <= ptr_t'(1));
    if (sample && read_steady)
      p_read_forward : assert final (ptr_t'(read_ptr - read_ptr_past_r) <= ptr_t'(1));
  end

`ifndef FORMAL
  // Check the same in the simulator
  a_order :
  assert property (@(posedge i_rclk) disable iff (!checking)
      read |-> r_data == read_count_r[WIDTH-1:0])
  else $error("formal_afifo: entry read out of order, lost or duplicated");

  a_no_read_empty :
  assert property (@(posedge i_rclk) disable iff (!checking) read |-> stored != '0)
  else $error("formal_afifo: read of an entry never written");

  a_no_write_full :
  assert property (@(posedge i_wclk) disable iff (!checking) write |-> stored < count_t'(DEPTH))
  else $error("formal_afifo: write over an unread entry");

  a_stored_bound :
  assert property (@(negedge i_gclk) disable iff (!checking) stored <= count_t'(DEPTH))
  else $error("formal_afifo: more entries stored than the depth");

  a_write_count :
  assert property (@(posedge i_wclk) disable iff (!rst_n || wclr) write_ptr == ptr_t'(write_count_r))
  else $error("formal_afifo: write pointer apart from the writes accepted");

  a_read_count :
  assert property (@(posedge i_rclk) disable iff (!rst_n || rclr) read_ptr == ptr_t'(read_count_r))
  else $error("formal_afifo: read pointer apart from the reads made");
`endif

endmodule
