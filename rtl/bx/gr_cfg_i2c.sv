// I2C target

module gr_cfg_i2c
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_scl,
    input  logic       i_sda,
    output logic       o_sda_oe,
    input  logic [6:0] i_address,
    output logic       o_wr_valid,
    output logic [7:0] o_wr_addr,
    output logic [7:0] o_wr_data,
    output logic       o_rd_req,
    output logic [7:0] o_rd_addr,
    input  logic [7:0] i_rd_data,
    output logic       o_start,
    output logic       o_stop,
    output logic       o_open
);

  // A new level must be seen on FILTER + 1 samples, which spans at least
  // 50 ns at either bunch clock.
  localparam int FILTER = (BUILD == BUILD_TRAIN) ? 1 : 2;
  localparam int SYNC_STAGES = 2;
  localparam int LINES = 2;
  localparam int SCL = 0;
  localparam int SDA = 1;
  localparam int BITS = 8;

  typedef enum logic [2:0] {
    IDLE         = 3'd0,
    ADDRESS      = 3'd1,
    ADDRESS_ACK  = 3'd2,
    RECEIVE      = 3'd3,
    RECEIVE_ACK  = 3'd4,
    TRANSMIT     = 3'd5,
    TRANSMIT_ACK = 3'd6
  } state_e;

  logic [LINES-1:0] line_sync;
  logic [FILTER-1:0] history_r[LINES];
  logic [LINES-1:0] line_r;
  logic sda_late_r;
  logic scl_prev_r;
  logic sda_prev_r;
  logic scl;
  logic sda;
  logic scl_rise;
  logic scl_fall;
  logic start;
  logic stop;

  state_e state_r;
  state_e state_nxt;
  logic [3:0] count_r;
  logic [3:0] count_nxt;
  logic [7:0] shift_r;
  logic [7:0] shift_nxt;
  logic [7:0] pointer_r;
  logic [7:0] pointer_nxt;
  logic have_pointer_r;
  logic have_pointer_nxt;
  logic reading_r;
  logic reading_nxt;
  logic acked_r;
  logic acked_nxt;
  logic sda_oe_r;
  logic sda_oe_nxt;
  logic open_r;
  logic open_nxt;
  logic wr_valid_r;
  logic wr_valid_nxt;
  logic [7:0] wr_addr_r;
  logic [7:0] wr_addr_nxt;
  logic [7:0] wr_data_r;
  logic [7:0] wr_data_nxt;
  logic rd_req_r;
  logic rd_req_nxt;
  logic [7:0] rd_addr_r;
  logic [7:0] rd_addr_nxt;
  logic start_r;
  logic stop_r;

  // Synchronize both lines; the idle bus is high
  gr_cell_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_scl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_scl),
      .o_q    (line_sync[SCL])
  );

  gr_cell_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_sda (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_sda),
      .o_q    (line_sync[SDA])
  );

  // Filter spikes: take a level once the last samples agree
  for (genvar line = 0; line < LINES; line++) begin : g_filter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        history_r[line] <= '1;
        line_r[line]    <= 1'b1;
      end else begin
        history_r[line] <= FILTER'({history_r[line], line_sync[line]});
        if (history_r[line] == {FILTER{line_sync[line]}}) begin
          line_r[line] <= line_sync[line];
        end
      end
    end
  end

  // Delay SDA by one sample so that a master hold time of zero, skewed by
  // one sample in the synchronizers, never looks like a START or STOP.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sda_late_r <= 1'b1;
      scl_prev_r <= 1'b1;
      sda_prev_r <= 1'b1;
    end else begin
      sda_late_r <= line_r[SDA];
      scl_prev_r <= line_r[SCL];
      sda_prev_r <= sda_late_r;
    end
  end

  // Detect edges and bus conditions
  assign scl = line_r[SCL];
  assign sda = sda_late_r;
  assign scl_rise = scl && !scl_prev_r;
  assign scl_fall = !scl && scl_prev_r;
  assign start = scl && scl_prev_r && sda_prev_r && !sda;
  assign stop = scl && scl_prev_r && !sda_prev_r && sda;

  // Byte engine
  always_comb begin
    state_nxt        = state_r;
    count_nxt        = count_r;
    shift_nxt        = shift_r;
    pointer_nxt      = pointer_r;
    have_pointer_nxt = have_pointer_r;
    reading_nxt      = reading_r;
    acked_nxt        = acked_r;
    sda_oe_nxt       = sda_oe_r;
    open_nxt         = open_r;
    wr_valid_nxt     = 1'b0;
    wr_addr_nxt      = wr_addr_r;
    wr_data_nxt      = wr_data_r;
    rd_req_nxt       = 1'b0;
    rd_addr_nxt      = rd_addr_r;

    if (stop) begin
      state_nxt  = IDLE;
      sda_oe_nxt = 1'b0;
      open_nxt   = 1'b0;
    end else if (start) begin
      state_nxt        = ADDRESS;
      count_nxt        = '0;
      sda_oe_nxt       = 1'b0;
      open_nxt         = 1'b1;
      have_pointer_nxt = 1'b0;
    end else if (scl_rise) begin
      case (state_r)
        ADDRESS, RECEIVE: begin
          shift_nxt = {shift_r[BITS-2:0], sda};
          count_nxt = count_r + 1'b1;
        end
        TRANSMIT: count_nxt = count_r + 1'b1;
        TRANSMIT_ACK: begin
          // Count the byte sent and fetch the next one if the master wants it
          acked_nxt   = !sda;
          pointer_nxt = pointer_r + 1'b1;
          rd_req_nxt  = !sda;
          rd_addr_nxt = pointer_r + 1'b1;
        end
        default:  ;
      endcase
    end else if (scl_fall) begin
      case (state_r)
        ADDRESS: begin
          if (count_r == 4'(BITS)) begin
            if (shift_r[BITS-1:1] == i_address) begin
              state_nxt   = ADDRESS_ACK;
              sda_oe_nxt  = 1'b1;
              reading_nxt = shift_r[0];
              rd_req_nxt  = shift_r[0];
              rd_addr_nxt = pointer_r;
            end else begin
              state_nxt = IDLE;
            end
          end
        end
        ADDRESS_ACK: begin
          count_nxt = '0;
          if (reading_r) begin
            state_nxt  = TRANSMIT;
            shift_nxt  = i_rd_data;
            sda_oe_nxt = !i_rd_data[BITS-1];
          end else begin
            state_nxt  = RECEIVE;
            sda_oe_nxt = 1'b0;
          end
        end
        RECEIVE: begin
          // Store the byte at its ACK; the first byte sets the pointer
          if (count_r == 4'(BITS)) begin
            state_nxt  = RECEIVE_ACK;
            sda_oe_nxt = 1'b1;
            if (have_pointer_r) begin
              wr_valid_nxt = 1'b1;
              wr_addr_nxt  = pointer_r;
              wr_data_nxt  = shift_r;
              pointer_nxt  = pointer_r + 1'b1;
            end else begin
              pointer_nxt      = shift_r;
              have_pointer_nxt = 1'b1;
            end
          end
        end
        RECEIVE_ACK: begin
          state_nxt  = RECEIVE;
          count_nxt  = '0;
          sda_oe_nxt = 1'b0;
        end
        TRANSMIT: begin
          if (count_r == 4'(BITS)) begin
            state_nxt  = TRANSMIT_ACK;
            sda_oe_nxt = 1'b0;
          end else begin
            shift_nxt  = {shift_r[BITS-2:0], 1'b0};
            sda_oe_nxt = !shift_r[BITS-2];
          end
        end
        TRANSMIT_ACK: begin
          if (acked_r) begin
            state_nxt  = TRANSMIT;
            count_nxt  = '0;
            shift_nxt  = i_rd_data;
            sda_oe_nxt = !i_rd_data[BITS-1];
          end else begin
            state_nxt = IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= IDLE;
      count_r        <= '0;
      shift_r        <= '0;
      pointer_r      <= '0;
      have_pointer_r <= 1'b0;
      reading_r      <= 1'b0;
      acked_r        <= 1'b0;
      sda_oe_r       <= 1'b0;
      open_r         <= 1'b0;
      wr_valid_r     <= 1'b0;
      wr_addr_r      <= '0;
      wr_data_r      <= '0;
      rd_req_r       <= 1'b0;
      rd_addr_r      <= '0;
      start_r        <= 1'b0;
      stop_r         <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      count_r        <= count_nxt;
      shift_r        <= shift_nxt;
      pointer_r      <= pointer_nxt;
      have_pointer_r <= have_pointer_nxt;
      reading_r      <= reading_nxt;
      acked_r        <= acked_nxt;
      sda_oe_r       <= sda_oe_nxt;
      open_r         <= open_nxt;
      wr_valid_r     <= wr_valid_nxt;
      wr_addr_r      <= wr_addr_nxt;
      wr_data_r      <= wr_data_nxt;
      rd_req_r       <= rd_req_nxt;
      rd_addr_r      <= rd_addr_nxt;
      start_r        <= start;
      stop_r         <= stop;
    end
  end

  assign o_sda_oe   = sda_oe_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_addr  = wr_addr_r;
  assign o_wr_data  = wr_data_r;
  assign o_rd_req   = rd_req_r;
  assign o_rd_addr  = rd_addr_r;
  assign o_start    = start_r;
  assign o_stop     = stop_r;
  assign o_open     = open_r;

`ifndef SYNTHESIS

  a_edges_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scl_rise && scl_fall) && !(start && stop));

  a_drive_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sda_oe |-> state_r inside {ADDRESS_ACK, RECEIVE_ACK, TRANSMIT});

  // SDA changes only after SCL has fallen, or at a bus condition that releases it
  a_drive_after_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_sda_oe
  ) |-> $past(
      scl_fall || start || stop
  ));

  a_write_at_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> state_r == RECEIVE_ACK && o_sda_oe);

  a_write_inside_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> o_open);

  a_open_until_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(o_open) |-> $past(stop));

  a_open_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_open) |-> $past(start));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 4'(BITS));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {IDLE, ADDRESS, ADDRESS_ACK,
                                                                           RECEIVE, RECEIVE_ACK,
                                                                           TRANSMIT, TRANSMIT_ACK});

`endif

endmodule
