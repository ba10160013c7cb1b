// Event builder read side

module gr_evb_reader
  import gr_pkg::*;
#(
    parameter int DEPTH = DERAND_DEPTH,
    parameter int BUFFER_DEPTH = 4,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Derandomizer port, taken on every other cycle when needed
    input  logic [  ADDR_W:0] i_commit_ptr,
    output logic              o_rd_take,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  upw_t              i_rd_data,

    // Uplink FIFO
    output logic o_u_valid,
    input  logic i_u_ready,
    output upw_t o_u_data
);

  localparam int INDEX_W = $clog2(BUFFER_DEPTH);

  typedef logic [ADDR_W:0] ptr_t;
  typedef logic [INDEX_W:0] count_t;

  logic   slot_r;
  ptr_t   rd_ptr_r;
  logic   issued_r;
  logic   returned_r;
  count_t count;
  count_t pending;

  // Own every other cycle of the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= 1'b0;
    end else begin
      slot_r <= !slot_r;
    end
  end

  // Read a committed word when the buffer has space for it
  assign pending = count + count_t'(issued_r) + count_t'(returned_r);
  assign o_rd_take = slot_r && !i_abort && (rd_ptr_r != i_commit_ptr) &&
      (pending < count_t'(BUFFER_DEPTH));
  assign o_rd_addr = rd_ptr_r[ADDR_W-1:0];

  // Follow each read through the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rd_ptr_r   <= '0;
      issued_r   <= 1'b0;
      returned_r <= 1'b0;
    end else begin
      rd_ptr_r   <= rd_ptr_r + ptr_t'(o_rd_take);
      issued_r   <= o_rd_take;
      returned_r <= issued_r;
    end
  end

  // Buffer the read words for the FIFO
  gr_evb_obuf #(
      .DEPTH(BUFFER_DEPTH)
  ) u_obuf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (i_abort),
      .i_push   (returned_r),
      .i_data   (i_rd_data),
      .o_count  (count),
      .o_u_valid(o_u_valid),
      .i_u_ready(i_u_ready),
      .o_u_data (o_u_data)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  initial begin
    if (BUFFER_DEPTH != (1 << INDEX_W))
      $fatal(1, "gr_evb_reader: BUFFER_DEPTH must be a power of two");
  end

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending <= count_t'(BUFFER_DEPTH))
  else $error("gr_evb_reader: buffer overrun");

  a_read_behind_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (i_commit_ptr - rd_ptr_r) <= ptr_t'(DEPTH))
  else $error("gr_evb_reader: read pointer past the commit pointer");

  a_every_other_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_take |=> !o_rd_take)
  else $error("gr_evb_reader: port taken in two cycles running");

`endif

endmodule
