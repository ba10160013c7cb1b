// Asynchronous FIFO

module gr_afifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH_LOG2 = 3
) (
    // Write side
    input  logic                i_wclk,
    input  logic                i_wrst_n,
    input  logic                i_wclr,
    input  logic                i_wstop,
    input  logic                i_w_valid,
    output logic                o_w_ready,
    input  logic [   WIDTH-1:0] i_w_data,
    output logic [DEPTH_LOG2:0] o_w_level,

    // Read side
    input  logic                i_rclk,
    input  logic                i_rrst_n,
    input  logic                i_rclr,
    input  logic                i_rstop,
    output logic                o_r_valid,
    input  logic                i_r_ready,
    output logic [   WIDTH-1:0] o_r_data,
    output logic [DEPTH_LOG2:0] o_r_level
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  // Gray codes of two pointers DEPTH apart differ in their two upper bits
  localparam ptr_t FULL_GRAY_DIFF = ptr_t'(3) << (PTR_W - 2);

  function automatic ptr_t bin_to_gray(ptr_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t value);
    ptr_t result;
    result[PTR_W-1] = value[PTR_W-1];
    for (int index = PTR_W - 2; index >= 0; index--) begin
      result[index] = result[index+1] ^ value[index];
    end
    return result;
  endfunction

  logic [WIDTH-1:0] mem[DEPTH];

  logic write_run;
  logic full;
  logic write;
  ptr_t write_bin_r;
  ptr_t write_bin_nxt;
  ptr_t write_gray_r;
  ptr_t read_gray_wsync;
  ptr_t read_bin_wsync;
  ptr_t write_level_r;

  logic read_run;
  logic read;
  ptr_t read_bin_r;
  ptr_t read_bin_nxt;
  ptr_t read_gray_r;
  ptr_t write_gray_rsync;
  ptr_t write_bin_rsync;
  ptr_t read_level_r;

  logic fetch_more;
  logic fetch;
  ptr_t fetch_bin_r;
  ptr_t fetch_bin_nxt;
  ptr_t fetch_gray_r;
  logic head_valid_r;
  logic [WIDTH-1:0] head_data_r;

  // ---------------------------------------------------------------------------
  // Write side

  assign write_run = i_wrst_n && !i_wclr;
  assign full = (write_gray_r ^ read_gray_wsync) == FULL_GRAY_DIFF;
  assign o_w_ready = write_run && !i_wstop && !full;
  assign write = i_w_valid && o_w_ready;
  assign write_bin_nxt = write_bin_r + ptr_t'(write);

  // Advance the write pointer
  always_ff @(posedge i_wclk) begin
    if (!write_run) begin
      write_bin_r  <= '0;
      write_gray_r <= '0;
    end else begin
      write_bin_r  <= write_bin_nxt;
      write_gray_r <= bin_to_gray(write_bin_nxt);
    end
  end

  // Store the entry
  always_ff @(posedge i_wclk) begin
    if (write) begin
      mem[write_bin_r[DEPTH_LOG2-1:0]] <= i_w_data;
    end
  end

  // Bring the read pointer over. The synchronizer is held at zero in clear,
  // so a pointer of the peer from before the clear is never seen after it.
  gr_sync_bit #(
      .WIDTH(PTR_W)
  ) u_read_ptr_sync (
      .i_clk  (i_wclk),
      .i_rst_n(write_run),
      .i_d    (read_gray_r),
      .o_q    (read_gray_wsync)
  );

  // Count entries, frozen while stopped
  assign read_bin_wsync = gray_to_bin(read_gray_wsync);
  always_ff @(posedge i_wclk) begin
    if (!write_run) begin
      write_level_r <= '0;
    end else if (!i_wstop) begin
      write_level_r <= write_bin_r - read_bin_wsync;
    end
  end

  assign o_w_level = write_level_r;

  // ---------------------------------------------------------------------------
  // Read side

  assign read_run = i_rrst_n && !i_rclr;
  assign o_r_valid = read_run && !i_rstop && head_valid_r;
  assign read = o_r_valid && i_r_ready;
  assign read_bin_nxt = read_bin_r + ptr_t'(read);

  // Advance the read pointer
  always_ff @(posedge i_rclk) begin
    if (!read_run) begin
      read_bin_r  <= '0;
      read_gray_r <= '0;
    end else begin
      read_bin_r  <= read_bin_nxt;
      read_gray_r <= bin_to_gray(read_bin_nxt);
    end
  end

  // Bring the write pointer over
  gr_sync_bit #(
      .WIDTH(PTR_W)
  ) u_write_ptr_sync (
      .i_clk  (i_rclk),
      .i_rst_n(read_run),
      .i_d    (write_gray_r),
      .o_q    (write_gray_rsync)
  );

  // Refill the head register. Only the read pointer goes back to the writer,
  // so an entry keeps its slot in the storage while it waits in the head.
  assign fetch_more = fetch_gray_r != write_gray_rsync;
  assign fetch = read_run && !i_rstop && fetch_more && (!head_valid_r || read);
  assign fetch_bin_nxt = fetch_bin_r + ptr_t'(fetch);

  always_ff @(posedge i_rclk) begin
    if (!read_run) begin
      fetch_bin_r  <= '0;
      fetch_gray_r <= '0;
      head_valid_r <= 1'b0;
    end else begin
      fetch_bin_r  <= fetch_bin_nxt;
      fetch_gray_r <= bin_to_gray(fetch_bin_nxt);
      if (fetch) begin
        head_valid_r <= 1'b1;
      end else if (read) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  // Register the entry behind the read multiplexer. It was written at least
  // one synchronizer delay before the fetch, so the crossing path ends here
  // and needs only a maximum delay.
  always_ff @(posedge i_rclk) begin
    if (fetch) begin
      head_data_r <= mem[fetch_bin_r[DEPTH_LOG2-1:0]];
    end
  end

  assign o_r_data = head_data_r;

  // Count entries; none are offered while stopped
  assign write_bin_rsync = gray_to_bin(write_gray_rsync);
  always_ff @(posedge i_rclk) begin
    if (!read_run || i_rstop) begin
      read_level_r <= '0;
    end else begin
      read_level_r <= write_bin_rsync - read_bin_r;
    end
  end

  assign o_r_level = read_level_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (DEPTH_LOG2 < 1) $fatal(1, "gr_afifo: DEPTH_LOG2 must be at least 1");
  end

  // Values of the previous cycle
  logic write_run_past;
  ptr_t write_bin_past;
  ptr_t write_gray_past;
  logic read_run_past;
  ptr_t read_bin_past;
  ptr_t read_gray_past;
  logic read_hold_past;
  logic [WIDTH-1:0] read_data_past;

  always_ff @(posedge i_wclk) begin
    write_run_past  <= write_run;
    write_bin_past  <= write_bin_r;
    write_gray_past <= write_gray_r;
  end

  always_ff @(posedge i_rclk) begin
    read_run_past  <= read_run;
    read_bin_past  <= read_bin_r;
    read_gray_past <= read_gray_r;
    read_hold_past <= read_run && !i_rstop && o_r_valid && !i_r_ready;
    read_data_past <= o_r_data;
  end

  // Pointer steps while out of reset and clear
  logic write_steady;
  logic read_steady;
  ptr_t write_step;
  ptr_t read_step;

  assign write_steady = write_run && write_run_past;
  assign read_steady = read_run && read_run_past;
  assign write_step = write_bin_r - write_bin_past;
  assign read_step = read_bin_r - read_bin_past;

  // Write side
  a_no_write_when_full :
  assert property (@(posedge i_wclk) write |-> !full)
  else $error("gr_afifo: write while full");

  a_write_ready_in_reset :
  assert property (@(posedge i_wclk) !write_run |-> !o_w_ready)
  else $error("gr_afifo: write side ready while in reset or clear");

  a_write_gray_one_bit :
  assert property (@(posedge i_wclk) write_steady |-> $onehot0(write_gray_r ^ write_gray_past))
  else $error("gr_afifo: write Gray pointer changed in more than one bit");

  a_write_ptr_forward :
  assert property (@(posedge i_wclk) write_steady |-> write_step <= ptr_t'(1))
  else $error("gr_afifo: write pointer moved backwards");

  a_write_level_bound :
  assert property (@(posedge i_wclk)
      (write_run && !i_wstop) |-> (write_bin_r - read_bin_wsync) <= ptr_t'(DEPTH))
  else $error("gr_afifo: write-side level above depth");

  a_write_level_out_bound :
  assert property (@(posedge i_wclk) write_run |-> o_w_level <= ptr_t'(DEPTH))
  else $error("gr_afifo: write level output above depth");

  // Read side
  logic empty;
  assign empty = read_gray_r == write_gray_rsync;

  a_no_read_when_empty :
  assert property (@(posedge i_rclk) read |-> !empty)
  else $error("gr_afifo: read while empty");

  a_head_unread :
  assert property (@(posedge i_rclk) (read_run && !i_rstop && head_valid_r) |-> !empty)
  else $error("gr_afifo: head register holds an entry already read");

  a_fetch_ahead :
  assert property (@(posedge i_rclk) read_run |-> fetch_bin_r == read_bin_r + ptr_t'(head_valid_r))
  else $error("gr_afifo: fetch pointer apart from the read pointer and head");

  a_read_valid_in_reset :
  assert property (@(posedge i_rclk) !read_run |-> !o_r_valid)
  else $error("gr_afifo: read side valid while in reset or clear");

  a_read_gray_one_bit :
  assert property (@(posedge i_rclk) read_steady |-> $onehot0(read_gray_r ^ read_gray_past))
  else $error("gr_afifo: read Gray pointer changed in more than one bit");

  a_read_ptr_forward :
  assert property (@(posedge i_rclk) read_steady |-> read_step <= ptr_t'(1))
  else $error("gr_afifo: read pointer moved backwards");

  a_read_level_bound :
  assert property (@(posedge i_rclk)
      (read_run && !i_rstop) |-> (write_bin_rsync - read_bin_r) <= ptr_t'(DEPTH))
  else $error("gr_afifo: read-side level above depth");

  a_read_level_out_bound :
  assert property (@(posedge i_rclk) read_run |-> o_r_level <= ptr_t'(DEPTH))
  else $error("gr_afifo: read level output above depth");

  a_read_data_held :
  assert property (@(posedge i_rclk)
      (read_hold_past && read_run && !i_rstop) |-> (o_r_valid && o_r_data == read_data_past))
  else $error("gr_afifo: head entry dropped or changed before it was read");
`endif

endmodule
