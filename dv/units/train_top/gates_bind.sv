// Known outputs of the gr_train_top netlist

// Status
bind gr_train_top tb_gate_check #(.NAME("o_busy"), .WIDTH($bits(o_busy)))
    u_known_busy (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_busy));
bind gr_train_top tb_gate_check #(.NAME("o_chip_sat"), .WIDTH($bits(o_chip_sat)))
    u_known_chip_sat (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_chip_sat));

// Column selection and readout
bind gr_train_top tb_gate_check #(.NAME("o_col_sel_en"), .WIDTH($bits(o_col_sel_en)))
    u_known_col_sel_en (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_sel_en));
bind gr_train_top tb_gate_check #(.NAME("o_col_sel"), .WIDTH($bits(o_col_sel)))
    u_known_col_sel (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_sel));
bind gr_train_top tb_gate_check #(.NAME("o_col_erase"), .WIDTH($bits(o_col_erase)))
    u_known_col_erase (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_col_erase));
bind gr_train_top tb_gate_check #(.NAME("o_rd_col_en"), .WIDTH($bits(o_rd_col_en)))
    u_known_rd_col_en (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_col_en));
bind gr_train_top tb_gate_check #(.NAME("o_rd_col"), .WIDTH($bits(o_rd_col)))
    u_known_rd_col (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_col));
bind gr_train_top tb_gate_check #(.NAME("o_rd_time"), .WIDTH($bits(o_rd_time)))
    u_known_rd_time (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_time));

// Ramp
bind gr_train_top tb_gate_check #(.NAME("o_ramp_reset"), .WIDTH($bits(o_ramp_reset)))
    u_known_ramp_reset (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_reset));
bind gr_train_top tb_gate_check #(.NAME("o_ramp_start"), .WIDTH($bits(o_ramp_start)))
    u_known_ramp_start (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_start));
bind gr_train_top tb_gate_check #(.NAME("o_ramp_range"), .WIDTH($bits(o_ramp_range)))
    u_known_ramp_range (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_ramp_range));
bind gr_train_top tb_gate_check #(.NAME("o_rd_dual"), .WIDTH($bits(o_rd_dual)))
    u_known_rd_dual (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_rd_dual));

// Power pulsing
bind gr_train_top tb_gate_check #(.NAME("o_pwr_analog"), .WIDTH($bits(o_pwr_analog)))
    u_known_pwr_analog (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_analog));
bind gr_train_top tb_gate_check #(.NAME("o_pwr_adc"), .WIDTH($bits(o_pwr_adc)))
    u_known_pwr_adc (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_adc));
bind gr_train_top tb_gate_check #(.NAME("o_pwr_link"), .WIDTH($bits(o_pwr_link)))
    u_known_pwr_link (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_pwr_link));

// Calibration and I2C
bind gr_train_top tb_gate_check #(.NAME("o_cal_pulse"), .WIDTH($bits(o_cal_pulse)))
    u_known_cal_pulse (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_cal_pulse));
bind gr_train_top tb_gate_check #(.NAME("o_sda_oe"), .WIDTH($bits(o_sda_oe)))
    u_known_sda_oe (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_sda_oe));

// Chain line
bind gr_train_top tb_gate_check #(.NAME("o_dout_oe"), .WIDTH($bits(o_dout_oe)))
    u_known_dout_oe (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_dout_oe));
bind gr_train_top tb_gate_check #(.NAME("o_dout"), .WIDTH($bits(o_dout)))
    u_known_dout (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_dout));
bind gr_train_top tb_gate_check #(.NAME("o_end_readout"), .WIDTH($bits(o_end_readout)))
    u_known_end_readout (.i_clk_bx, .i_clk_core, .i_rst_n, .i_value(o_end_readout));
