// Discriminators and front-end levels

module tb_disc
  import tb_cont_pkg::*;
#(
    parameter int CHANNELS = tb_cont_pkg::CHANNELS,
    parameter int COLUMNS  = tb_cont_pkg::COLUMNS
) (
    input  logic                i_clk_core,
    output logic [CHANNELS-1:0] o_disc,
    output logic                o_ext_trig,
    output logic [CHANNELS-1:0] o_gain,
    output logic                o_trig_valid,
    output logic                o_noise_veto
);

  int pulses = 0;
  int veto_level = 0;

  initial begin
    o_disc = '0;
    o_ext_trig = 1'b0;
    o_gain = '0;
    o_trig_valid = 1'b0;
    o_noise_veto = 1'b0;
  end

  // Pulse one channel after a delay, or the external trigger for channel -1
  task automatic pulse(int channel, realtime delay, realtime width);
    pulses++;
    fork
      begin
        #(delay);
        if (channel < 0) o_ext_trig = 1'b1;
        else o_disc[channel] = 1'b1;
        #(width);
        if (channel < 0) o_ext_trig = 1'b0;
        else o_disc[channel] = 1'b0;
      end
    join_none
  endtask

  // Pulse one channel for a whole number of core cycles, a few times with cycles low between
  //
  // Each edge is placed a fixed fraction of a core period after a core clock edge, so every
  // pulse is sampled high by exactly 'high' core edges whatever the phase of the two clocks.
  task automatic tot(int channel, realtime delay, int high, int low, int count, realtime phase);
    pulses += count;
    fork
      begin
        #(delay);
        @(posedge i_clk_core);
        #(phase);
        repeat (count) begin
          o_disc[channel] = 1'b1;
          repeat (high) @(posedge i_clk_core);
          #(phase);
          o_disc[channel] = 1'b0;
          repeat (low) @(posedge i_clk_core);
          #(phase);
        end
      end
    join_none
  endtask

  // Change the gain bits after a delay
  task automatic set_gain(realtime delay, logic [CHANNELS-1:0] value);
    fork
      begin
        #(delay);
        o_gain = value;
      end
    join_none
  endtask

  // Change the validation level after a delay
  task automatic set_valid(realtime delay, logic level);
    fork
      begin
        #(delay);
        o_trig_valid = level;
      end
    join_none
  endtask

  // Raise the veto across one falling edge, and keep it high while requests overlap
  task automatic veto(realtime delay, realtime width);
    fork
      begin
        #(delay);
        veto_level++;
        o_noise_veto = 1'b1;
        #(width);
        veto_level--;
        if (veto_level == 0) o_noise_veto = 1'b0;
      end
    join_none
  endtask

endmodule
