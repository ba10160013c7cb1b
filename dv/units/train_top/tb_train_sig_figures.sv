// Signature timing figures of the train chips

module tb_train_sig_figures;
  import gr_pkg::*;
  import tb_train_pkg::*;

  localparam int TABLE_IDLE_LIMIT = 620;

  bit pass_figures = $test$plusargs("pass_figures");
  bit reported = 1'b0;
  int failures[CHIPS];

  function automatic bit in_register_image(int target, int bit_index);
    case (UPSET_TARGET_NAMES[target])
      "IND_ADDR", "IND_DATA", "CRC_CTRL", "TAB_CRC_REF": return 1'b0;
      "GAIN_CTRL": return bit_index < 2 || bit_index > 3;
      default: return 1'b1;
    endcase
  endfunction

  // Pass figures come from chip 0, which the runs that ask for them load with a train
  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_chip
    tb_sig_figures #(
        .BUILD_NAME      ("train"),
        .TABLE_IDLE_LIMIT(TABLE_IDLE_LIMIT)
    ) u_figures (
        .clk_bx        (tb_train_top.clk_bx),
        .clk_core      (tb_train_top.clk_core),
        .enable        (pass_figures && chip == 0),
        .sig_rst_n     (tb_train_top.g_chip[chip].u_dut.u_core.u_cfg.u_sig.i_rst_n),
        .image_write   (tb_train_top.g_chip[chip].u_dut.u_core.u_cfg.u_sig.i_image_write),
        .reg_crc_passes(tb_train_top.g_chip[chip].u_dut.u_core.u_cfg.u_sig.o_reg_crc_passes),
        .crc_status    (tb_train_top.g_chip[chip].u_dut.u_core.u_cfg.u_sig.o_status),
        .crc_ctrl      (tb_train_top.g_chip[chip].u_dut.u_core.u_cfg.u_sig.i_crc_ctrl),
        .tab_rst_n     (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.i_rst_n),
        .msg_valid     (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.o_msg_valid),
        .msg_ready     (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.i_msg_ready),
        .message       (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.o_msg),
        .epoch         (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.i_epoch),
        .table_write   (tb_train_top.g_chip[chip].u_dut.u_core.u_tabcrc.i_ped_write),
        .stream_valid  (tb_train_top.g_chip[chip].u_dut.u_core.u_ped.i_c_valid),
        .mailbox_valid (tb_train_top.g_chip[chip].u_dut.u_core.u_ped.i_mreq_valid)
    );

    // Time every upset of two or three copies. The timing runs in this process rather than a forked one,
    // because Verilator 5.052 fails on a task of the monitor called from a fork.
    bit timing = 1'b0;
    realtime timing_since = 0.0;

    always @(tb_train_top.g_chip[chip].upset_go) begin
      if ($countones(tb_train_top.g_chip[chip].upset_copies) >= 2 && timing && timing_since < $realtime)
        $display("%0t bunch %0d: chip %0d %s bit %0d double upset not timed, the previous one still is", $realtime,
                 tb_train_top.bunch, chip, UPSET_TARGET_NAMES[tb_train_top.g_chip[chip].upset_index],
                 tb_train_top.g_chip[chip].upset_bit);
    end

    always @(tb_train_top.g_chip[chip].upset_go) begin
      if ($countones(tb_train_top.g_chip[chip].upset_copies) >= 2) begin
        int target;
        int bit_index;
        target = tb_train_top.g_chip[chip].upset_index;
        bit_index = tb_train_top.g_chip[chip].upset_bit;
        timing = 1'b1;
        timing_since = $realtime;
        u_figures.time_double($sformatf("chip %0d %s", chip, UPSET_TARGET_NAMES[target]), bit_index,
                              target >= BX_SHADOW, in_register_image(target, bit_index), tb_train_top.bunch);
        timing = 1'b0;
      end
    end
  end

  // Count the stream words that chip 0 takes while its statistics run is in progress
  logic stats_running;
  logic stream_word;
  int running_words = 0;

  assign stats_running = tb_train_top.g_chip[0].u_dut.u_core.u_ped.u_stats.o_running;
  assign stream_word = tb_train_top.g_chip[0].u_dut.u_core.u_ped.i_c_valid &&
      tb_train_top.g_chip[0].u_dut.u_core.u_ped.o_c_ready;

  initial
    if (pass_figures)
      forever begin
        @(negedge tb_train_top.clk_core);
        if (stats_running && stream_word) running_words++;
      end

  // Report once the stimulus has ended, ahead of the testbench's result line
  always @(negedge tb_train_top.clk_bx) begin
    if (!reported && tb_train_top.end_seen && tb_train_top.bunch > tb_train_top.end_bunch) begin
      reported = 1'b1;
      failures[0] = g_chip[0].u_figures.report();
      failures[1] = g_chip[1].u_figures.report();
      failures[2] = g_chip[2].u_figures.report();
      failures[3] = g_chip[3].u_figures.report();
      if (failures.sum() > 0) tb_train_top.error($sformatf("%0d signature timing checks failed", failures.sum()));

      // The loaded passes must have met a statistics run that is still in progress
      if (pass_figures) begin
        $display("tb_train_sig_figures: chip 0 took %0d stream words with its statistics run in progress, running %0d",
                 running_words, stats_running);
        if (running_words == 0 || !stats_running)
          tb_train_top.error("chip 0 loaded its table passes without a statistics run in progress");
      end
    end
  end

endmodule

bind tb_train_top tb_train_sig_figures u_sig_figures ();
