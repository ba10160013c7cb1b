// Fine time stamp store

module gr_fine_store
  import gr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Column messages
    input logic      i_msg_valid,
    input fine_msg_t i_msg,

    // Stamp writes from the write queue
    input  logic     i_wr_valid,
    input  fine_wr_t i_wr,
    output logic     o_wr_ready,

    // Stamp reads of the conversion drain
    input  logic         i_rd_req_valid,
    output logic         o_rd_req_ready,
    input  fine_rd_req_t i_rd_req,
    output logic         o_rd_rsp_valid,
    output fine_rd_rsp_t o_rd_rsp,

    // Completed bunches and columns
    input  logic     i_done_valid,
    input  ts_t      i_done_ts,
    output colmask_t o_col_done
);

  localparam int COLUMNS = CONT_COLUMNS;
  localparam int CHANNELS = CONT_CHANNELS;
  localparam int ENTRIES = COLUMNS * CHANNELS;
  localparam int ADDR_W = COL_W + CH_W;

  typedef enum logic {
    TURN_READ  = 1'b0,
    TURN_WRITE = 1'b1
  } turn_e;

  turn_e turn_r;
  logic write_grant;
  logic read_grant;

  logic access_write_r;
  logic access_read_r;
  fine_wr_t access_r;
  logic msg_here;
  logic owner_match;
  logic entry_valid;
  logic write_now;

  logic ram_en;
  logic [ADDR_W-1:0] ram_addr;
  fine_stamp_t ram_rdata;

  ts_t owner_r[COLUMNS];
  colmask_t owned_r;
  logic [COLUMNS-1:0][CHANNELS-1:0] valid_r;
  colmask_t done_r;
  colmask_t msg_column;
  colmask_t done_column;

  logic rsp_valid_r;
  logic rsp_entry_valid_r;

  // ---------------------------------------------------------------------------
  // Port turns

  // Give a contested cycle to the side that lost the last one; the drain wins the first
  assign write_grant = i_wr_valid && (!i_rd_req_valid || turn_r == TURN_WRITE);
  assign read_grant  = i_rd_req_valid && (!i_wr_valid || turn_r == TURN_READ);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= TURN_READ;
    end else if (i_wr_valid && i_rd_req_valid) begin
      turn_r <= write_grant ? TURN_READ : TURN_WRITE;
    end
  end

  assign o_wr_ready = write_grant;
  assign o_rd_req_ready = read_grant;

  // Register the granted access, which uses the RAM in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_write_r <= 1'b0;
      access_read_r  <= 1'b0;
    end else begin
      access_write_r <= write_grant;
      access_read_r  <= read_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_grant) begin
      access_r <= i_wr;
    end else if (read_grant) begin
      access_r.col <= i_rd_req.col;
      access_r.ch  <= i_rd_req.ch;
    end
  end

  // ---------------------------------------------------------------------------
  // Owner and valid checks

  // See a message of this cycle before the write, as if it had been applied first
  assign msg_here = i_msg_valid && i_msg.valid && (i_msg.col == access_r.col);
  assign owner_match = msg_here ? (i_msg.ts == access_r.ts)
      : (owned_r[access_r.col] && (owner_r[access_r.col] == access_r.ts));
  assign entry_valid = !msg_here && valid_r[access_r.col][access_r.ch];
  assign write_now = access_write_r && owner_match && !entry_valid;

  // ---------------------------------------------------------------------------
  // Stamp RAM

  assign ram_en = write_now || access_read_r;
  assign ram_addr = {access_r.col, access_r.ch};

  gr_ram_sp #(
      .WIDTH(FINE_STAMP_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (write_now),
      .i_addr (ram_addr),
      .i_wdata(access_r.stamp),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= access_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (access_read_r) begin
      rsp_entry_valid_r <= valid_r[access_r.col][access_r.ch];
    end
  end

  // Answer an entry without a stamp with the no-stamp code, never with unwritten RAM data
  assign o_rd_rsp_valid = rsp_valid_r;
  assign o_rd_rsp.valid = rsp_entry_valid_r;
  assign o_rd_rsp.stamp = rsp_entry_valid_r ? ram_rdata : FINE_NO_STAMP;

  // ---------------------------------------------------------------------------
  // Valid bits, owners and done bits

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      msg_column[column]  = i_msg_valid && i_msg.valid && (i_msg.col == col_t'(column));
      done_column[column] = i_done_valid && owned_r[column] && (owner_r[column] == i_done_ts);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      owned_r <= '0;
      done_r  <= '1;
    end else begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (msg_column[column]) begin
          valid_r[column] <= '0;
          owned_r[column] <= 1'b1;
          done_r[column]  <= 1'b0;
        end else if (done_column[column]) begin
          done_r[column] <= 1'b1;
        end
      end
      if (write_now) begin
        valid_r[access_r.col][access_r.ch] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int column = 0; column < COLUMNS; column++) begin
      if (msg_column[column]) begin
        owner_r[column] <= i_msg.ts;
      end
    end
  end

  assign o_col_done = done_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  ts_t  last_done_r;
  logic done_seen_r;
  ts_t  msg_lead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r <= 1'b0;
    end else if (i_done_valid) begin
      done_seen_r <= 1'b1;
      last_done_r <= i_done_ts;
    end
  end

  assign msg_lead = i_msg.ts - last_done_r;

  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_now |=> (owned_r[$past(
      access_r.col
  )] && (owner_r[$past(
      access_r.col
  )] == $past(
      access_r.ts
  ))))
  else $error("gr_fine_store: stamp written into a column owned by another bunch");

  a_drain_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_grant |-> done_r[i_rd_req.col])
  else $error("gr_fine_store: stamp read of column %0d before its bunch is complete", i_rd_req.col);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_grant && read_grant))
  else $error("gr_fine_store: write and read granted in one cycle");

  a_message_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_msg_valid && done_seen_r) |-> (
      msg_lead != '0 && !msg_lead[TS_W-1]))
  else
    $error(
        "gr_fine_store: message of bunch %0d not later than completed bunch %0d",
        i_msg.ts,
        last_done_r
    );
`endif

endmodule
