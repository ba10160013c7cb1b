// I2C master

module tb_i2c_master
  import tb_cont_pkg::*;
#(
    parameter int CHANNELS = tb_cont_pkg::CHANNELS,
    parameter int COLUMNS  = tb_cont_pkg::COLUMNS,
    parameter logic [6:0] ADDRESS = 7'h50,
    parameter int BIT_NS = 2500
) (
    input  logic i_clk_bx,
    input  int   i_bunch,
    input  logic i_sda_oe,
    output logic o_scl,
    output logic o_sda,
    output int   o_errors
);

  localparam int MAX_BYTES = 64;

  // Split each bit period as at 400 kHz: 1,300 ns low, 1,200 ns high, data 300 ns after the fall of SCL
  localparam realtime T_LOW = BIT_NS * 0.52 * 1ns;
  localparam realtime T_HIGH = BIT_NS * 0.48 * 1ns;
  localparam realtime T_DATA = BIT_NS * 0.12 * 1ns;
  localparam realtime T_BUS_FREE = T_LOW;

  typedef enum int {
    WRITE,
    READ,
    PROBE
  } kind_e;

  typedef struct {
    kind_e kind;
    int chip;
    int index;
    int start;
    int span;
    int line;
    logic [7:0] address;
    int count;
    logic [8*MAX_BYTES-1:0] value;
    logic [8*MAX_BYTES-1:0] mask;
    string name;
  } transfer_t;

  typedef struct {
    int index;
    int start;
    logic [7:0] address;
    int count;
    string value;
    string mask;
  } expected_read_t;

  transfer_t queue[$];
  expected_read_t expected_reads[$];
  logic [6:0] target = ADDRESS;
  logic master_low = 1'b0;
  logic high_phase = 1'b0;
  bit abort = 1'b0;
  bit busy = 1'b0;
  string stimulus = "";

  // Last completed write, for the testbench's register tracking
  int writes_done = 0;
  int reads_done = 0;
  int reads_checked = 0;
  logic [7:0] last_address;
  int last_count;
  logic [8*MAX_BYTES-1:0] last_value;

  // Last completed read, for checkers that judge the value themselves
  int last_read_start;
  logic [7:0] last_read_address;
  int last_read_count;
  logic [8*MAX_BYTES-1:0] last_read_value;

  assign o_sda = !(master_low || i_sda_oe === 1'b1);

  initial begin
    o_scl = 1'b1;
    o_errors = 0;
  end

  function automatic void error(string text);
    o_errors++;
    $display("ERROR %0t bunch %0d: I2C %s", $realtime, i_bunch, text);
  endfunction

  // Read the start bunch, address, byte count, value and mask of each rd line, after a chip index with indexed
  function automatic int load(string path, string stimulus_path, bit indexed = 1'b0);
    int file;
    string line;
    expected_read_t read;
    stimulus = stimulus_path;
    expected_reads.delete();
    file = $fopen(path, "r");
    if (file == 0) return -1;
    read.index = -1;
    while ($fgets(line, file) != 0) begin
      if (indexed) begin
        if ($sscanf(line, "%d %d %h %d %s %s", read.index, read.start, read.address, read.count, read.value, read.mask)
            == 6)
          expected_reads.push_back(read);
      end else if ($sscanf(line, "%d %h %d %s %s", read.start, read.address, read.count, read.value, read.mask) == 5)
        expected_reads.push_back(read);
    end
    $fclose(file);
    return expected_reads.size();
  endfunction

  // A chip of -1 is the one in target when the transfer starts; index is the chip field of an indexed reads.txt
  function automatic void write(int start, int line, logic [7:0] address, int count,
                                logic [8*MAX_BYTES-1:0] value, int span, int chip = -1, int index = -1);
    transfer_t transfer;
    transfer.kind = WRITE;
    transfer.chip = chip;
    transfer.index = index;
    transfer.start = start;
    transfer.span = span;
    transfer.line = line;
    transfer.address = address;
    transfer.count = count;
    transfer.value = value;
    transfer.mask = '0;
    transfer.name = index >= 0 ? $sformatf("wr chip %0d %02x", index, address) : $sformatf("wr %02x", address);
    queue.push_back(transfer);
  endfunction

  function automatic void read(int start, int line, logic [7:0] address, int count, int span,
                               int chip = -1, int index = -1);
    transfer_t transfer;
    transfer.kind = READ;
    transfer.chip = chip;
    transfer.index = index;
    transfer.start = start;
    transfer.span = span;
    transfer.line = line;
    transfer.address = address;
    transfer.count = count;
    transfer.value = '0;
    transfer.mask = '0;
    transfer.name = index >= 0 ? $sformatf("rd chip %0d %02x", index, address) : $sformatf("rd %02x", address);
    queue.push_back(transfer);
  endfunction

  // Read that the testbench checks itself, sent before anything queued
  function automatic void probe(string name, logic [7:0] address, int count, logic [8*MAX_BYTES-1:0] value,
                                logic [8*MAX_BYTES-1:0] mask, int chip = -1);
    transfer_t transfer;
    transfer.kind = PROBE;
    transfer.chip = chip;
    transfer.index = -1;
    transfer.start = -1;
    transfer.span = 0;
    transfer.line = 0;
    transfer.address = address;
    transfer.count = count;
    transfer.value = value;
    transfer.mask = mask;
    transfer.name = name;
    queue.push_front(transfer);
  endfunction

  // Drop queued transfers and end the one in progress with a STOP
  function automatic void flush();
    queue.delete();
    abort = busy;
  endfunction

  function automatic void restart();
    reads_checked = 0;
  endfunction

  function automatic bit idle();
    return !busy && queue.size() == 0;
  endfunction

  // Bus conditions

  // Pull SDA at once, because the bus has already been free for T_BUS_FREE, so the START falls in its own bunch
  task automatic start_condition();
    master_low = 1'b1;
    #(T_HIGH / 2);
    o_scl = 1'b0;
  endtask

  task automatic repeated_start();
    #(T_DATA);
    master_low = 1'b0;
    #(T_LOW - T_DATA);
    o_scl = 1'b1;
    #(T_HIGH / 2);
    master_low = 1'b1;
    #(T_HIGH / 2);
    o_scl = 1'b0;
  endtask

  task automatic stop_condition();
    #(T_DATA);
    master_low = 1'b1;
    #(T_LOW - T_DATA);
    o_scl = 1'b1;
    #(T_HIGH / 2);
    master_low = 1'b0;
  endtask

  // Clock one bit out, 1 releasing SDA, and sample the bus in the high phase
  task automatic clock_bit(input logic drive, output logic sampled);
    #(T_DATA);
    master_low = !drive;
    #(T_LOW - T_DATA);
    o_scl = 1'b1;
    high_phase = 1'b1;
    #(T_HIGH / 2);
    sampled = o_sda;
    #(T_HIGH / 2);
    high_phase = 1'b0;
    o_scl = 1'b0;
  endtask

  // Send a byte and return the acknowledge bit (0 is ACK)
  task automatic send_byte(input logic [7:0] data, output logic nack);
    logic level;
    for (int index = 7; index >= 0; index--) begin
      clock_bit(data[index], level);
      if (level !== data[index]) error($sformatf("SDA held low by the target while the master sent bit %0d", index));
    end
    clock_bit(1'b1, nack);
  endtask

  task automatic receive_byte(input logic last, output logic [7:0] data);
    logic level;
    for (int index = 7; index >= 0; index--) begin
      clock_bit(1'b1, level);
      data[index] = level;
    end
    clock_bit(last, level);
  endtask

  // Run one transfer from its START to its STOP
  task automatic run(transfer_t transfer);
    logic nack;
    logic [8*MAX_BYTES-1:0] seen = '0;
    logic [6:0] chip = transfer.chip < 0 ? target : 7'(transfer.chip);
    int stop_bunch;
    start_condition();
    send_byte({chip, 1'b0}, nack);
    if (nack !== 1'b0) begin
      error($sformatf("%s: no ACK of the chip address %02x", transfer.name, chip));
      stop_condition();
      return;
    end
    send_byte(transfer.address, nack);
    if (nack !== 1'b0) error($sformatf("%s: no ACK of the register address", transfer.name));
    if (transfer.kind == WRITE) begin
      for (int index = 0; index < transfer.count && !abort; index++) begin
        send_byte(transfer.value[8*index+:8], nack);
        if (nack !== 1'b0) error($sformatf("%s: no ACK of data byte %0d", transfer.name, index));
      end
    end else begin
      repeated_start();
      send_byte({chip, 1'b1}, nack);
      if (nack !== 1'b0) error($sformatf("%s: no ACK of the read address", transfer.name));
      for (int index = 0; index < transfer.count && !abort; index++) begin
        logic [7:0] data;
        receive_byte(index == transfer.count - 1, data);
        seen[8*index+:8] = data;
      end
    end
    stop_condition();
    stop_bunch = i_bunch;
    if (abort) return;
    if (transfer.kind != PROBE && stop_bunch >= transfer.start + transfer.span)
      error($sformatf("%s (stimulus line %0d): STOP at bunch %0d, after its span ends at %0d", transfer.name,
                      transfer.line, stop_bunch, transfer.start + transfer.span));
    if (transfer.kind == WRITE) begin
      last_address = transfer.address;
      last_count = transfer.count;
      last_value = transfer.value;
      writes_done++;
    end else begin
      last_read_start = transfer.start;
      last_read_address = transfer.address;
      last_read_count = transfer.count;
      last_read_value = seen;
      reads_done++;
      check_read(transfer, seen);
    end
  endtask

  // Compare a read with reads.txt or with the probe's own value
  function automatic void check_read(transfer_t transfer, logic [8*MAX_BYTES-1:0] seen);
    byte unsigned value_bytes[];
    byte unsigned mask_bytes[];
    byte unsigned seen_bytes[];
    expected_read_t expected;
    bit differs = 1'b0;
    seen_bytes = new[transfer.count];
    foreach (seen_bytes[index]) seen_bytes[index] = seen[8*index+:8];
    if (transfer.kind == PROBE) begin
      for (int index = 0; index < transfer.count; index++) begin
        if (((seen[8*index+:8] ^ transfer.value[8*index+:8]) & transfer.mask[8*index+:8]) != 0) differs = 1'b1;
      end
      if (differs) begin
        value_bytes = new[transfer.count];
        foreach (value_bytes[index]) value_bytes[index] = transfer.value[8*index+:8];
        error($sformatf("%s: expected %s, seen %s", transfer.name, bytes_hex(value_bytes), bytes_hex(seen_bytes)));
      end else begin
        $display("%0t bunch %0d: %s read %s as expected", $realtime, i_bunch, transfer.name,
                 bytes_hex(seen_bytes));
      end
      return;
    end
    if (reads_checked >= expected_reads.size()) begin
      error($sformatf("%s (stimulus line %0d): no expected value in reads.txt", transfer.name, transfer.line));
      return;
    end
    expected = expected_reads[reads_checked];
    reads_checked++;
    if (expected.start != transfer.start || expected.address != transfer.address || expected.count != transfer.count
        || expected.index != transfer.index) begin
      error($sformatf("%s (stimulus line %0d): reads.txt lists bunch %0d address %02x instead", transfer.name,
                      transfer.line, expected.start, expected.address));
      return;
    end
    hex_bytes(expected.value, transfer.count, value_bytes);
    hex_bytes(expected.mask, transfer.count, mask_bytes);
    for (int index = 0; index < transfer.count; index++) begin
      if (((seen_bytes[index] ^ value_bytes[index]) & mask_bytes[index]) != 0) begin
        error($sformatf("read mismatch%s at register %02x\n  stimulus: %s:%0d: %0d rd %02x %0d\n  expected: %s (mask %s)\n  seen:     %s",
                        transfer.index >= 0 ? $sformatf(" of chip %0d", transfer.index) : "",
                        8'(transfer.address + index), stimulus, transfer.line, transfer.start, transfer.address,
                        transfer.count, bytes_hex(value_bytes), bytes_hex(mask_bytes), bytes_hex(seen_bytes)));
        return;
      end
    end
    if (mask_bytes.or() == 0)
      $display("%0t bunch %0d: %s of %0d bytes not compared, the case is lossy", $realtime, i_bunch,
               transfer.name, transfer.count);
    else
      $display("%0t bunch %0d: %s of %0d bytes matches the model", $realtime, i_bunch, transfer.name,
               transfer.count);
  endfunction

  // Target changes of SDA while SCL is high would be START or STOP conditions
  always @(i_sda_oe) begin
    if (high_phase) error("the target changed SDA while SCL was high");
  end

  // Serve the queue in order, each transfer at its own bunch
  initial begin
    transfer_t transfer;
    forever begin
      while (queue.size() == 0) @(negedge i_clk_bx);
      transfer = queue.pop_front();
      while (transfer.start >= 0 && i_bunch < transfer.start) @(negedge i_clk_bx);
      if (transfer.start >= 0 && i_bunch > transfer.start + 1)
        error($sformatf("%s (stimulus line %0d) starts at bunch %0d, late for bunch %0d", transfer.name,
                        transfer.line, i_bunch, transfer.start));
      busy = 1'b1;
      run(transfer);
      #(T_BUS_FREE);
      busy = 1'b0;
      abort = 1'b0;
    end
  end

endmodule
