// Signature timing figures

module tb_sig_figures
  import gr_pkg::*;
#(
    parameter string BUILD_NAME = "cont",
    parameter int TABLE_IDLE_LIMIT = 1200
) (
    input logic clk_bx,
    input logic clk_core,
    input logic enable,

    // Register walker and status, bunch domain
    input logic                    sig_rst_n,
    input logic                    image_write,
    input logic [SIG_PASSES_W-1:0] reg_crc_passes,
    input logic [             2:0] crc_status,
    input logic [             1:0] crc_ctrl,

    // Table walker, its messages and the other users of the table port, core domain
    input logic     tab_rst_n,
    input logic     msg_valid,
    input logic     msg_ready,
    input tab_msg_t message,
    input logic     epoch,
    input logic     table_write,
    input logic     stream_valid,
    input logic     mailbox_valid
);

  localparam int REG_PASS_BUNCHES = 40;
  localparam int REG_FAULT_LIMIT = 3 * REG_PASS_BUNCHES;
  localparam int SHADOW_FAULT_LIMIT = 3;

  // A double upset that declares nothing is given up after this many bunch clocks
  localparam int DOUBLE_WAIT_BUNCHES = 5 * REG_PASS_BUNCHES;

  typedef enum int {
    REGISTER_PASS,
    TABLE_IDLE,
    TABLE_LOAD,
    KINDS
  } kind_e;

  int count[KINDS] = '{default: 0};
  int low[KINDS] = '{default: 0};
  int high[KINDS] = '{default: 0};
  int failures = 0;
  int most_streamed = 0;

  function automatic void fail(string text);
    failures++;
    $display("ERROR %0t: %s", $realtime, text);
  endfunction

  function automatic void take(kind_e kind, int length);
    low[kind] = count[kind] == 0 ? length : (length < low[kind] ? length : low[kind]);
    high[kind] = length > high[kind] ? length : high[kind];
    count[kind]++;
  endfunction

  // Time register passes between steps of REG_CRC_PASSES, skipping any that a written image byte held
  int reg_bunches = 0;
  bit reg_open = 1'b0;
  bit reg_held = 1'b0;
  logic [SIG_PASSES_W-1:0] reg_seen = '0;

  always @(negedge clk_bx) begin
    if (enable && !sig_rst_n) begin
      reg_open = 1'b0;
      reg_seen = '0;
    end else if (enable) begin
      if (reg_crc_passes != reg_seen) begin
        if (reg_open && !reg_held) begin
          take(REGISTER_PASS, reg_bunches);
          if (reg_bunches != REG_PASS_BUNCHES)
            fail($sformatf("register pass of %0d bunch clocks, the specification's is %0d", reg_bunches,
                           REG_PASS_BUNCHES));
        end
        reg_seen = reg_crc_passes;
        reg_open = 1'b1;
        reg_held = 1'b0;
        reg_bunches = 0;
      end
      reg_held |= image_write;
      reg_bunches++;
    end
  end

  // Time table passes from the handover of a result to the offer of the next. A pass that a write, a restart
  // or a core reset cut short is skipped, and the rest are sorted by whether the stream used the port.
  int table_cycles = 0;
  bit table_open = 1'b0;
  bit table_cut = 1'b0;
  bit table_offered = 1'b1;
  int streamed = 0;
  bit mailbox = 1'b0;
  logic epoch_seen = 1'b0;

  always @(negedge clk_core) begin
    if (enable && !tab_rst_n) begin
      table_open = 1'b0;
      epoch_seen = epoch;
    end else if (enable) begin
      table_cycles++;

      // Close the pass at its offer
      if (msg_valid && !message.write && !table_offered) begin
        table_offered = 1'b1;
        if (table_open && !table_cut && streamed == 0 && !mailbox) begin
          take(TABLE_IDLE, table_cycles);
          if (table_cycles > TABLE_IDLE_LIMIT)
            fail($sformatf("table pass of %0d core cycles with the port idle, over the specification's %0d",
                           table_cycles, TABLE_IDLE_LIMIT));
        end else if (table_open && !table_cut && streamed > 0) begin
          take(TABLE_LOAD, table_cycles);
          most_streamed = streamed > most_streamed ? streamed : most_streamed;
        end
        table_open = 1'b0;
      end

      // Open the next at the handover
      if (msg_valid && msg_ready && !message.write) begin
        table_open = 1'b1;
        table_offered = 1'b0;
        table_cut = 1'b0;
        streamed = 0;
        mailbox = 1'b0;
        table_cycles = 0;
      end

      table_cut |= table_write || epoch != epoch_seen;
      streamed += stream_valid;
      mailbox |= mailbox_valid;
      epoch_seen = epoch;
    end
  end

  // Count bunch clock edges from a double upset to the status bit that declares it
  task automatic time_double(string target, int bit_index, bit shadow, bit in_image, int bunch);
    int status_bit = shadow ? CRC_STATUS_SHADOW_ERR : CRC_STATUS_REG_CRC_ERR;
    string status_name = shadow ? "SHADOW_ERR" : "REG_CRC_ERR";
    int limit = shadow ? SHADOW_FAULT_LIMIT : REG_FAULT_LIMIT;
    bit expected = shadow || (crc_ctrl[CRC_CTRL_REG_CHECK] && in_image);
    if (crc_status[status_bit]) begin
      $display("%0t bunch %0d: double upset of %s bit %0d not timed, %s already set", $realtime, bunch, target,
               bit_index, status_name);
      return;
    end
    for (int clocks = 1; clocks <= DOUBLE_WAIT_BUNCHES; clocks++) begin
      @(posedge clk_bx);
      @(negedge clk_bx);
      if (!crc_status[status_bit]) continue;
      $display("figure %s %s double upset to %s: %0d bunch clocks (%s bit %0d at bunch %0d)", BUILD_NAME,
               shadow ? "shadow" : "register", status_name, clocks, target, bit_index, bunch);
      if (clocks > limit)
        fail($sformatf("%s set %0d bunch clocks after a double upset, over the specification's %0d", status_name,
                       clocks, limit));
      return;
    end
    if (expected)
      fail($sformatf("%s not set within %0d bunch clocks of a double upset of %s bit %0d", status_name,
                     DOUBLE_WAIT_BUNCHES, target, bit_index));
    else
      $display("%0t bunch %0d: double upset of %s bit %0d, %s neither expected nor set", $realtime, bunch, target,
               bit_index, status_name);
  endtask

  // Print the pass figures; every kind must have been timed
  function automatic int report();
    if (!enable) return failures;
    $display("figure %s register pass: %0d to %0d bunch clocks over %0d passes", BUILD_NAME, low[REGISTER_PASS],
             high[REGISTER_PASS], count[REGISTER_PASS]);
    $display("figure %s table pass idle: worst %0d core cycles over %0d passes (shortest %0d)", BUILD_NAME,
             high[TABLE_IDLE], count[TABLE_IDLE], low[TABLE_IDLE]);
    $display("figure %s table pass under load: worst %0d core cycles over %0d passes (shortest %0d)", BUILD_NAME,
             high[TABLE_LOAD], count[TABLE_LOAD], low[TABLE_LOAD]);
    $display("tb_sig_figures: up to %0d core cycles of a loaded table pass with a stream entry offered to the table",
             most_streamed);
    if (count[REGISTER_PASS] == 0 || count[TABLE_IDLE] == 0 || count[TABLE_LOAD] == 0)
      fail($sformatf("%0d register passes, %0d idle and %0d loaded table passes timed", count[REGISTER_PASS],
                     count[TABLE_IDLE], count[TABLE_LOAD]));
    return failures;
  endfunction

endmodule
