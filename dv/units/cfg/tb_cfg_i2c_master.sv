// I2C master model

`timescale 1ns / 1ps

module tb_cfg_i2c_master #(
    parameter real T_LOW = 1300.0,
    parameter real T_HIGH = 1200.0,
    parameter real T_SU_DAT = 100.0,
    parameter real T_HD_STA = 600.0,
    parameter real T_SU_STA = 600.0,
    parameter real T_SU_STO = 600.0,
    parameter real T_BUF = 1300.0,
    parameter real T_VD_DAT = 900.0,
    parameter real T_RISE = 300.0,
    parameter real SPIKE_MAX = 45.0
) (
    output logic o_scl,
    output logic o_sda,
    output logic o_scl_spike,
    output logic o_sda_spike,
    input  logic i_sda,
    input  logic i_target_oe
);

  // Knobs
  bit spikes = 1'b0;
  int late_data_pct = 30;

  // Bus state seen by the tests
  bit busy = 1'b0;
  int data_bytes = 0;
  realtime last_rise = 0.0;
  realtime last_fall = 0.0;
  realtime start_time = 0.0;
  realtime stop_time = 0.0;

  // Times of the last byte: the SCL fall after its eighth bit, and the rise
  // and fall of its ninth clock
  realtime byte_fall8 = 0.0;
  realtime byte_rise9 = 0.0;
  realtime byte_fall9 = 0.0;

  // The same two times for each data byte of the last write
  realtime data_fall8[$];
  realtime data_rise9[$];
  realtime transaction_start = 0.0;

  // Target timing statistics
  int errors = 0;
  int oe_changes = 0;
  realtime oe_delay_max = 0.0;

  initial begin
    o_scl = 1'b1;
    o_sda = 1'b1;
    o_scl_spike = 1'b0;
    o_sda_spike = 1'b0;
  end

  // Check that the target changes SDA only while SCL is low, within the
  // data valid time less the rise time of the released line
  // The target is judged once it is out of reset
  bit armed = 1'b0;
  logic target_oe_last = 1'b0;

  task automatic arm();
    target_oe_last = i_target_oe;
    armed = 1'b1;
  endtask

  always @(i_target_oe) begin
    if (armed && !$isunknown(i_target_oe) && i_target_oe !== target_oe_last) begin
      target_oe_last = i_target_oe;
      oe_changes++;
      if (o_scl) begin
        $error("i2c: target changed SDA while SCL was high at %0t", $realtime);
        errors++;
      end else begin
        if ($realtime - last_fall > oe_delay_max) oe_delay_max = $realtime - last_fall;
        if ($realtime - last_fall > T_VD_DAT - T_RISE) begin
          $error("i2c: SDA changed %0.1f ns after SCL fell, limit %0.1f ns", $realtime - last_fall,
                 T_VD_DAT - T_RISE);
          errors++;
        end
      end
    end
  end

  // Pulse one line for less than the filter time
  task automatic spike(input bit on_scl, input realtime at);
    realtime width;
    width = 5.0 + real'($urandom_range(0, int'(SPIKE_MAX - 5.0)));
    fork
      begin
        #(at);
        if (on_scl) o_scl_spike = 1'b1;
        else o_sda_spike = 1'b1;
        #(width);
        if (on_scl) o_scl_spike = 1'b0;
        else o_sda_spike = 1'b0;
      end
    join_none
  endtask

  // Drive one bit and sample SDA in the middle of the high phase
  task automatic clock_bit(input bit value, output bit sampled);
    realtime hold;
    if ($urandom_range(0, 99) < late_data_pct) hold = T_LOW - T_SU_DAT;
    else if ($urandom_range(0, 1) == 0) hold = 0.0;
    else hold = real'($urandom_range(0, int'(T_LOW / 3.0)));
    if (spikes && $urandom_range(0, 3) == 0 && T_LOW - hold > 400.0) begin
      spike(1'b1, hold + (T_LOW - hold) / 2.0);
    end
    #(hold);
    o_sda = value;
    #(T_LOW - hold);
    o_scl = 1'b1;
    last_rise = $realtime;
    if (spikes && $urandom_range(0, 3) == 0) spike(1'b1, T_HIGH / 4.0);
    if (spikes && $urandom_range(0, 3) == 0) spike(1'b0, T_HIGH * 0.6);
    #(T_HIGH / 2.0);
    sampled = i_sda;
    #(T_HIGH / 2.0);
    if (i_sda !== sampled) begin
      $error("i2c: SDA changed while SCL was high at %0t", $realtime);
      errors++;
    end
    o_scl = 1'b0;
    last_fall = $realtime;
  endtask

  task automatic do_start();
    if (busy) begin
      $error("i2c: START while the bus is busy");
      errors++;
    end
    busy = 1'b1;
    data_bytes = 0;
    transaction_start = $realtime;
    o_sda = 1'b0;
    start_time = $realtime;
    #(T_HD_STA);
    o_scl = 1'b0;
    last_fall = $realtime;
  endtask

  // SCL is low on entry
  task automatic do_repeated_start();
    #(T_LOW / 2.0);
    o_sda = 1'b1;
    #(T_LOW / 2.0);
    o_scl = 1'b1;
    last_rise = $realtime;
    #(T_SU_STA);
    o_sda = 1'b0;
    start_time = $realtime;
    #(T_HD_STA);
    o_scl = 1'b0;
    last_fall = $realtime;
  endtask

  task automatic do_stop();
    #(T_LOW / 2.0);
    o_sda = 1'b0;
    #(T_LOW / 2.0);
    o_scl = 1'b1;
    last_rise = $realtime;
    #(T_SU_STO);
    o_sda = 1'b1;
    stop_time = $realtime;
    busy = 1'b0;
    #(T_BUF);
  endtask

  task automatic do_write_byte(input logic [7:0] data, output bit ack);
    bit sampled;
    for (int index = 7; index >= 0; index--) begin
      clock_bit(data[index], sampled);
      if (sampled !== data[index]) begin
        $error("i2c: SDA read back %0b while sending %0b", sampled, data[index]);
        errors++;
      end
    end
    byte_fall8 = last_fall;
    clock_bit(1'b1, sampled);
    byte_rise9 = last_rise;
    byte_fall9 = last_fall;
    ack = !sampled;
  endtask

  task automatic do_read_byte(output logic [7:0] data, input bit ack);
    bit sampled;
    for (int index = 7; index >= 0; index--) begin
      clock_bit(1'b1, sampled);
      data[index] = sampled;
    end
    byte_fall8 = last_fall;
    clock_bit(!ack, sampled);
    byte_rise9 = last_rise;
    byte_fall9 = last_fall;
  endtask

  // One engine runs every bus operation, so that its code exists once
  typedef enum int {
    OP_START,
    OP_REPEATED_START,
    OP_STOP,
    OP_WRITE,
    OP_READ
  } op_e;

  op_e op_kind;
  logic [7:0] op_data;
  bit op_flag;
  logic [7:0] op_result;
  bit op_result_flag;
  int op_posted = 0;
  int op_done = 0;

  initial begin
    forever begin
      wait (op_posted != op_done);
      case (op_kind)
        OP_START: do_start();
        OP_REPEATED_START: do_repeated_start();
        OP_STOP: do_stop();
        OP_WRITE: do_write_byte(op_data, op_result_flag);
        OP_READ: do_read_byte(op_result, op_flag);
        default: ;
      endcase
      op_done++;
    end
  end

  task automatic run(input op_e kind, input logic [7:0] data, input bit flag, output logic [7:0] result,
                     output bit result_flag);
    wait (op_posted == op_done);
    op_kind = kind;
    op_data = data;
    op_flag = flag;
    op_posted++;
    wait (op_done == op_posted);
    result = op_result;
    result_flag = op_result_flag;
  endtask

  task automatic start_condition();
    logic [7:0] result;
    bit flag;
    run(OP_START, 8'h00, 1'b0, result, flag);
  endtask

  task automatic repeated_start();
    logic [7:0] result;
    bit flag;
    run(OP_REPEATED_START, 8'h00, 1'b0, result, flag);
  endtask

  task automatic stop_condition();
    logic [7:0] result;
    bit flag;
    run(OP_STOP, 8'h00, 1'b0, result, flag);
  endtask

  task automatic write_byte(input logic [7:0] data, output bit ack);
    logic [7:0] result;
    run(OP_WRITE, data, 1'b0, result, ack);
  endtask

  task automatic read_byte(output logic [7:0] data, input bit ack);
    bit flag;
    run(OP_READ, 8'h00, ack, data, flag);
  endtask

  // Write bytes from a register address on; ok is clear if any byte was NACKed
  task automatic write_regs(input logic [6:0] address, input logic [7:0] register, input logic [7:0] data[$],
                            output bit ok, input bit keep_open = 1'b0);
    bit ack;
    data_fall8 = {};
    data_rise9 = {};
    start_condition();
    write_byte({address, 1'b0}, ack);
    ok = ack;
    if (ack) begin
      write_byte(register, ack);
      ok &= ack;
      foreach (data[index]) begin
        write_byte(data[index], ack);
        ok &= ack;
        data_fall8.push_back(byte_fall8);
        data_rise9.push_back(byte_rise9);
        data_bytes++;
      end
    end
    if (!keep_open) stop_condition();
  endtask

  // Set the register address, then read with a repeated START; the window
  // times give, for each byte, the span in which the target fetched it
  task automatic read_regs(input logic [6:0] address, input logic [7:0] register, input int count,
                           output logic [7:0] data[$], output bit ok, output realtime window_start[$],
                           output realtime window_end[$]);
    bit ack;
    logic [7:0] value;
    data = {};
    window_start = {};
    window_end = {};
    start_condition();
    write_byte({address, 1'b0}, ack);
    ok = ack;
    if (ack) begin
      write_byte(register, ack);
      ok &= ack;
      repeated_start();
      write_byte({address, 1'b1}, ack);
      ok &= ack;
      for (int index = 0; index < count && ok; index++) begin
        window_start.push_back(index == 0 ? byte_fall8 : byte_rise9);
        window_end.push_back(byte_fall9);
        read_byte(value, index != count - 1);
        data.push_back(value);
      end
    end
    stop_condition();
  endtask

  // Read from the current address without setting it
  task automatic read_current(input logic [6:0] address, input int count, output logic [7:0] data[$],
                              output bit ok);
    bit ack;
    logic [7:0] value;
    data = {};
    start_condition();
    write_byte({address, 1'b1}, ack);
    ok = ack;
    for (int index = 0; index < count && ok; index++) begin
      read_byte(value, index != count - 1);
      data.push_back(value);
    end
    stop_condition();
  endtask

endmodule
