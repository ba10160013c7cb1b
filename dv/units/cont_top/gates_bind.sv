// Known outputs of the gr_cont_top netlist

// Status
bind gr_cont_top tb_gate_check #(.NAME("o_busy"), .WIDTH($bits(o_busy)))
    u_known_busy (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_busy));
bind gr_cont_top tb_gate_check #(.NAME("o_chip_sat"), .WIDTH($bits(o_chip_sat)))
    u_known_chip_sat (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_chip_sat));

// Column selection and readout
bind gr_cont_top tb_gate_check #(.NAME("o_col_sel_en"), .WIDTH($bits(o_col_sel_en)))
    u_known_col_sel_en (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_sel_en));
bind gr_cont_top tb_gate_check #(.NAME("o_col_sel"), .WIDTH($bits(o_col_sel)))
    u_known_col_sel (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_sel));
bind gr_cont_top tb_gate_check #(.NAME("o_col_erase"), .WIDTH($bits(o_col_erase)))
    u_known_col_erase (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_erase));
bind gr_cont_top tb_gate_check #(.NAME("o_rd_col_en"), .WIDTH($bits(o_rd_col_en)))
    u_known_rd_col_en (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_col_en));
bind gr_cont_top tb_gate_check #(.NAME("o_rd_col"), .WIDTH($bits(o_rd_col)))
    u_known_rd_col (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_col));
bind gr_cont_top tb_gate_check #(.NAME("o_rd_time"), .WIDTH($bits(o_rd_time)))
    u_known_rd_time (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_time));

// Ramp
bind gr_cont_top tb_gate_check #(.NAME("o_ramp_reset"), .WIDTH($bits(o_ramp_reset)))
    u_known_ramp_reset (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_reset));
bind gr_cont_top tb_gate_check #(.NAME("o_ramp_start"), .WIDTH($bits(o_ramp_start)))
    u_known_ramp_start (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_start));
bind gr_cont_top tb_gate_check #(.NAME("o_ramp_range"), .WIDTH($bits(o_ramp_range)))
    u_known_ramp_range (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_range));
bind gr_cont_top tb_gate_check #(.NAME("o_rd_dual"), .WIDTH($bits(o_rd_dual)))
    u_known_rd_dual (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_dual));

// Power pulsing
bind gr_cont_top tb_gate_check #(.NAME("o_pwr_analog"), .WIDTH($bits(o_pwr_analog)))
    u_known_pwr_analog (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_analog));
bind gr_cont_top tb_gate_check #(.NAME("o_pwr_adc"), .WIDTH($bits(o_pwr_adc)))
    u_known_pwr_adc (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_adc));
bind gr_cont_top tb_gate_check #(.NAME("o_pwr_link"), .WIDTH($bits(o_pwr_link)))
    u_known_pwr_link (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_link));

// Calibration and I2C
bind gr_cont_top tb_gate_check #(.NAME("o_cal_pulse"), .WIDTH($bits(o_cal_pulse)))
    u_known_cal_pulse (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_cal_pulse));
bind gr_cont_top tb_gate_check #(.NAME("o_sda_oe"), .WIDTH($bits(o_sda_oe)))
    u_known_sda_oe (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_sda_oe));

// Uplink
bind gr_cont_top tb_gate_check #(.NAME("o_up_data"), .WIDTH($bits(o_up_data)))
    u_known_up_data (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_up_data));

// Trigger-primitive link
bind gr_cont_top tb_gate_check #(.NAME("o_tp_data"), .WIDTH($bits(o_tp_data)))
    u_known_tp_data (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_tp_data));

// Interpolator
bind gr_cont_top tb_gate_check #(.NAME("o_fine_sel"), .WIDTH($bits(o_fine_sel)))
    u_known_fine_sel (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_fine_sel));
bind gr_cont_top tb_gate_check #(.NAME("o_fine_clear"), .WIDTH($bits(o_fine_clear)))
    u_known_fine_clear (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_fine_clear));
bind gr_cont_top tb_gate_check #(.NAME("o_fine_clear_sel"), .WIDTH($bits(o_fine_clear_sel)))
    u_known_fine_clear_sel (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_fine_clear_sel));
bind gr_cont_top tb_gate_check #(.NAME("o_fine_count_rise"), .WIDTH($bits(o_fine_count_rise)))
    u_known_fine_count_rise (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_fine_count_rise));
bind gr_cont_top tb_gate_check #(.NAME("o_fine_count_fall"), .WIDTH($bits(o_fine_count_fall)))
    u_known_fine_count_fall (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_fine_count_fall));
