// Tagged result array of the trigger primitives

module gr_tp_array #(
    parameter int SLOT_W  = 6,
    parameter int ENTRY_W = 38
) (
    input logic               i_wclk,
    input logic               i_w_valid,
    input logic [ SLOT_W-1:0] i_w_slot,
    input logic [ENTRY_W-1:0] i_w_data,

    input  logic               i_rclk,
    input  logic [ SLOT_W-1:0] i_r_slot,
    output logic [ENTRY_W-1:0] o_r_data
);

  localparam int SLOTS = 1 << SLOT_W;

  // The entries and the read register hold data only. The reader checks the
  // tag of every entry it takes, so neither needs a reset.
  logic [ENTRY_W-1:0] entry_r[SLOTS];
  logic [ENTRY_W-1:0] read_r;

  // Write in the core domain
  always_ff @(posedge i_wclk) begin
    if (i_w_valid) begin
      entry_r[i_w_slot] <= i_w_data;
    end
  end

  // Read on the falling bunch edge, so that the slot chosen after a rising
  // edge reaches the reader's registers at the next one. Every path that
  // crosses ends in read_r.
  always_ff @(negedge i_rclk) begin
    read_r <= entry_r[i_r_slot];
  end

  assign o_r_data = read_r;

`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge i_wclk) i_w_valid |-> !$isunknown(i_w_slot));
`endif

endmodule
