// Trigger-primitive channel

module gr_tp_chan
  import gr_pkg::*;
#(
    parameter int SLOT_W = TP_SLOT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Synchronized discriminator and ring slot of the current bunch
    input logic              i_disc,
    input logic [SLOT_W-1:0] i_slot,

    // Settings at the closure
    input logic                   i_enable,
    input logic                   i_mask,
    input logic [TP_OFFSET_W-1:0] i_offset,

    // Holding queue, popped by the cell that grants the channel
    input  logic                i_pop,
    output logic                o_request,
    output logic [  SLOT_W-1:0] o_pop_slot,
    output logic [TP_TOT_W-1:0] o_pop_energy,

    // Closure lost to a full queue
    output logic              o_loss,
    output logic [SLOT_W-1:0] o_loss_slot
);

  localparam int COUNT_W = 2;
  localparam logic [TP_TOT_W-1:0] TOT_LAST = TP_TOT_W'(TP_TOT_MAX - 1);

  typedef enum logic [1:0] {
    ST_WAIT_FALL = 2'd0,
    ST_ARMED     = 2'd1,
    ST_COUNT     = 2'd2
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [TP_TOT_W-1:0] tot_r;
  logic [SLOT_W-1:0] tag_r;

  logic close;
  logic [TP_TOT_W-1:0] tot;
  logic [TP_TOT_W:0] difference;
  logic [TP_TOT_W-1:0] energy;
  logic keep;
  logic push;

  logic [COUNT_W-1:0] count_r;
  logic head_r;
  logic write_index;
  logic [SLOT_W-1:0] slot_r[TP_QUEUE_DEPTH];
  logic [TP_TOT_W-1:0] energy_r[TP_QUEUE_DEPTH];

  // ---------------------------------------------------------------------------
  // Pulse measurement

  // Close on the fall or on the last count, which is the pulse's 255th high sample
  assign close = (state_r == ST_COUNT) && (!i_disc || tot_r == TOT_LAST);
  assign tot   = tot_r + TP_TOT_W'(i_disc);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_WAIT_FALL: begin
        if (!i_disc) begin
          state_nxt = ST_ARMED;
        end
      end
      ST_ARMED: begin
        if (i_disc) begin
          state_nxt = ST_COUNT;
        end
      end
      ST_COUNT: begin
        if (close) begin
          state_nxt = i_disc ? ST_WAIT_FALL : ST_ARMED;
        end
      end
      default: state_nxt = ST_WAIT_FALL;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_WAIT_FALL;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Start the count and take the tag at the leading edge
  always_ff @(posedge i_clk) begin
    if (state_r == ST_ARMED && i_disc) begin
      tot_r <= TP_TOT_W'(1);
      tag_r <= i_slot;
    end else if (state_r == ST_COUNT && i_disc) begin
      tot_r <= tot;
    end
  end

  // Judge the closure
  assign difference = {1'b0, tot} - {1'b0, i_offset};
  assign energy = difference[TP_TOT_W-1:0];
  assign keep = i_rst_n && close && !difference[TP_TOT_W] && (energy != '0) && i_enable && !i_mask;
  assign push = keep && (count_r != COUNT_W'(TP_QUEUE_DEPTH));

  assign o_loss = keep && (count_r == COUNT_W'(TP_QUEUE_DEPTH));
  assign o_loss_slot = tag_r;

  // ---------------------------------------------------------------------------
  // Holding queue

  // Push behind the head. The entry popped last stays in place for the cell's read one cycle
  // later, because a closure that finds the queue full is lost and never takes its place.
  assign write_index = head_r ^ count_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      head_r  <= 1'b0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(i_pop);
      head_r  <= head_r ^ i_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      slot_r[write_index]   <= tag_r;
      energy_r[write_index] <= energy;
    end
  end

  assign o_request = (count_r != '0);
  assign o_pop_slot = slot_r[!head_r];
  assign o_pop_energy = energy_r[!head_r];

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(TP_QUEUE_DEPTH))
  else $error("gr_tp_chan: holding queue beyond %0d entries", TP_QUEUE_DEPTH);

  a_no_silent_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (keep && count_r == COUNT_W'(TP_QUEUE_DEPTH)) |-> (o_loss && !push))
  else $error("gr_tp_chan: closure pushed into a full queue");

  a_loss_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loss |-> (count_r == COUNT_W'(TP_QUEUE_DEPTH)))
  else $error("gr_tp_chan: closure lost with room in the queue");

  a_pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_request)
  else $error("gr_tp_chan: pop from an empty queue");

  a_tot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_COUNT) |-> (tot_r != '0 && tot_r <= TOT_LAST))
  else $error("gr_tp_chan: TOT count %0d out of range", tot_r);

  a_energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (energy != '0))
  else $error("gr_tp_chan: closure of energy 0 queued");
`endif

endmodule
