// Pedestal subtraction, suppression and statistics

module gr_ped
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Core stream from the conversion
    input  logic      i_c_valid,
    output logic      o_c_ready,
    input  core_ent_t i_c_data,

    // Core stream to the event builder
    output logic      o_c_valid,
    input  logic      i_c_ready,
    output core_ent_t o_c_data,

    input logic i_abort,

    // Indirect access
    input  logic     i_mreq_valid,
    input  ind_req_t i_mreq_data,
    output logic     o_mrsp_valid,
    output ind_rsp_t o_mrsp_data,

    // Event counts from the event builder
    input logic i_evt_built,
    input logic i_evt_truncated,

    // Column with a stale pedestal entry
    output logic o_cnt_stale,

    // Table scan, served when the table port is otherwise idle
    input  logic                   i_scan_req,
    input  logic [PED_INDEX_W-1:0] i_scan_index,
    output logic                   o_scan_valid,
    output logic [PED_ENTRY_W-1:0] o_scan_data,

    // Entry written, one pulse each
    output logic o_table_write
);

  localparam int TABLE_DEPTH = 128;
  localparam int TABLE_ADDR_W = 7;
  localparam int ENTRIES = GAINS * CHANNELS;
  localparam int FIFO_DEPTH = 5;
  localparam int FIFO_PTR_W = 3;
  localparam int COUNTER_W = 32;
  localparam int CHANNEL_W = $bits(core_channel_t);

  // Statistics window indices
  localparam logic [11:0] STAT_INDEX_CONTROL = 12'(STAT_CONTROL);
  localparam logic [11:0] STAT_INDEX_MASK = 12'(STAT_MASK);
  localparam logic [11:0] STAT_INDEX_UNFILLED = 12'(STAT_UNFILLED);

  typedef enum logic [1:0] {
    MB_IDLE    = 2'd0,
    MB_ACCESS  = 2'd1,
    MB_RESPOND = 2'd2
  } mb_state_e;

  // Settings from the last CONFIG entry
  logic [GAINS-1:0] sub_en_r;
  logic [GAINS-1:0] sup_en_r;
  res_t res_r;
  gain_mode_e mode_r;
  ent_config_t in_config;
  logic res_change;
  logic mode_change;

  // Input and service arbitration
  logic init_busy_r;
  logic [TABLE_ADDR_W-1:0] init_addr_r;
  logic in_column_r;
  logic phase_r;
  logic hold_input;
  logic credit_ok;
  logic slot_ok;
  logic take;
  logic pipe_empty;
  logic fin_request;
  logic fin_grant;
  logic stats_running;
  logic [FIFO_PTR_W:0] occupancy;

  // Stream pipeline
  logic s0_valid_r;
  core_ent_t s0_data_r;
  core_channel_t s0_channel;
  logic s1_valid_r;
  core_ent_t s1_data_r;
  logic s1_sub_r;
  logic s1_sup_r;
  res_t s1_res_r;
  core_channel_t s1_channel;
  ped_entry_t s1_entry;
  logic s1_stale;
  logic s1_suppress;
  core_ent_t s1_result;
  logic stale_column_r;
  logic s2_valid_r;
  logic s2_drop_r;
  core_ent_t s2_data_r;
  logic s2_col_end_r;
  logic s2_timeout_r;
  logic s2_stuck_r;
  logic s2_stale_r;

  // Output FIFO
  core_ent_t fifo_r[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] write_ptr_r;
  logic [FIFO_PTR_W-1:0] read_ptr_r;
  logic [FIFO_PTR_W:0] fifo_count_r;
  logic push;
  logic pop;

  // Table port
  logic tab_en;
  logic tab_we;
  logic [TABLE_ADDR_W-1:0] tab_addr;
  logic [63:0] tab_wdata;
  logic [63:0] tab_rdata;
  logic fin_tab_en;
  logic fin_tab_we;
  logic [TABLE_ADDR_W-1:0] fin_tab_addr;
  logic [63:0] fin_tab_wdata;
  logic stream_read;
  logic port_busy;
  logic scan_serve;
  logic scan_valid_r;
  logic table_write_r;

  // Mailbox
  mb_state_e mb_state_r;
  logic mb_pending_r;
  ind_req_t mb_req_r;
  logic mb_start;
  logic mb_table;
  logic mb_counter;
  logic mb_stats;
  logic mb_error;
  logic rsp_valid_r;
  ind_rsp_t rsp_data_r;
  logic [63:0] stats_status;
  chmask_t stats_mask;
  chmask_t stats_unfilled;
  logic stats_control_write;
  logic stats_mask_write;

  // Core counters
  logic [COUNTER_W-1:0] counter_r[CCNT_COUNT];
  logic [CCNT_COUNT-1:0] counter_inc;
  logic [COUNTER_W-1:0] counter_value;

  // Index a table entry by gain and channel
  function automatic logic [TABLE_ADDR_W-1:0] table_index(logic gain, ch_t channel);
    return gain ? TABLE_ADDR_W'(CHANNELS) + TABLE_ADDR_W'(channel) : TABLE_ADDR_W'(channel);
  endfunction

  // ---------------------------------------------------------------------------
  // Table initialization after the hard reset

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      init_busy_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_busy_r) begin
      init_addr_r <= init_addr_r + TABLE_ADDR_W'(1);
      if (int'(init_addr_r) == ENTRIES - 1) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input

  assign pipe_empty = !s0_valid_r && !s1_valid_r && !s2_valid_r;
  assign fin_grant = fin_request && !init_busy_r && !in_column_r && pipe_empty
      && (mb_state_r == MB_IDLE);
  assign mb_start = mb_pending_r && (mb_state_r == MB_IDLE) && !fin_request && !init_busy_r
      && !in_column_r && pipe_empty;

  // Hold the stream between columns while a table access waits or runs. During a statistics
  // run also let the pipeline empty first, because the column's last samples may end the run,
  // and its finalization must come before the next column.
  assign hold_input = init_busy_r || (mb_state_r != MB_IDLE)
      || ((mb_pending_r || fin_request || (stats_running && !pipe_empty)) && !in_column_r);
  assign occupancy = fifo_count_r + (FIFO_PTR_W + 1)'(s0_valid_r) + (FIFO_PTR_W + 1)'(s1_valid_r)
      + (FIFO_PTR_W + 1)'(s2_valid_r);
  assign credit_ok = (occupancy < (FIFO_PTR_W + 1)'(FIFO_DEPTH));

  // Take a channel only every other cycle during a statistics run, so sample reads and
  // write-backs of the accumulators fall on alternate cycles
  assign slot_ok = !(stats_running && i_c_data.tag == CORE_CHANNEL && phase_r);

  assign o_c_ready = i_rst_n && (i_abort || (!hold_input && credit_ok && slot_ok));
  assign take = i_c_valid && o_c_ready && !i_abort;

  assign in_config = ent_config_t'(i_c_data.payload);
  assign res_change = take && (i_c_data.tag == CORE_CONFIG) && (in_config.cfg.res_code != res_r);
  assign mode_change = take && (i_c_data.tag == CORE_CONFIG) && (in_config.cfg.gain_mode != mode_r);

  // Fields used by the conversion and the event builder, or read only through the window
  logic unused_fields;
  assign unused_fields = ^{in_config.pad, in_config.cfg.ch_mask, in_config.cfg.ramp_reset,
                           in_config.cfg.ramp_settle, in_config.cfg.trunc_limit,
                           in_config.cfg.derand_high_water, in_config.cfg.gain_switch,
                           s0_channel.hit, s0_channel.time_code,
                           s0_channel.timeout, s0_channel.stuck, s0_channel.ped_stale,
                           s1_entry.reserved, s1_entry.nsig, s1_entry.rms};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sub_en_r <= CORE_CFG_RESET.ped_sub_en;
      sup_en_r <= CORE_CFG_RESET.ped_sup_en;
      res_r <= CORE_CFG_RESET.res_code;
      mode_r <= CORE_CFG_RESET.gain_mode;
      in_column_r <= 1'b0;
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      if (i_abort) begin
        in_column_r <= 1'b0;
      end else if (take) begin
        case (i_c_data.tag)
          CORE_CONFIG: begin
            sub_en_r <= in_config.cfg.ped_sub_en;
            sup_en_r <= in_config.cfg.ped_sup_en;
            res_r <= in_config.cfg.res_code;
            mode_r <= in_config.cfg.gain_mode;
          end
          CORE_COLUMN: in_column_r <= 1'b1;
          CORE_COL_END: in_column_r <= 1'b0;
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream pipeline

  assign s0_channel = core_channel_t'(s0_data_r.payload[CHANNEL_W-1:0]);
  assign s1_channel = core_channel_t'(s1_data_r.payload[CHANNEL_W-1:0]);
  assign s1_entry   = ped_entry_t'(tab_rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= take;
      s1_valid_r <= s0_valid_r;
      s2_valid_r <= s1_valid_r;
    end
  end

  // Carry the settings of the entry's gain with it
  always_ff @(posedge i_clk) begin
    if (take) begin
      s0_data_r <= i_c_data;
    end
    s1_data_r <= s0_data_r;
    s1_sub_r  <= sub_en_r[s0_channel.gain];
    s1_sup_r  <= sup_en_r[s0_channel.gain];
    s1_res_r  <= res_r;
  end

  // Subtract, suppress and flag a stale entry
  always_comb begin
    core_channel_t channel_word;
    logic [PED_W+1:0] difference;
    logic [PAYLOAD_W-1:0] end_payload;
    channel_word = s1_channel;
    difference = {2'b00, s1_channel.charge, 4'b0000} + (PED_W + 2)'(8) - {2'b00, s1_entry.ped};
    s1_suppress = s1_sup_r && ({s1_channel.charge, 4'b0000} <= s1_entry.thr);
    s1_stale = (s1_sub_r || s1_sup_r) && (s1_entry.res_tag != RES_TAG_ANY)
        && (s1_entry.res_tag != s1_res_r);
    if (s1_sub_r) begin
      channel_word.charge = difference[PED_W+1] ? '0 : difference[PED_W-1:4];
    end
    channel_word.ped_stale = s1_stale;
    if (BUILD == BUILD_TRAIN && s1_suppress) begin
      channel_word.charge = '0;
      channel_word.time_code = '0;
      channel_word.hit = 1'b0;
    end
    end_payload = s1_data_r.payload;
    end_payload[COL_END_STALE] = s1_data_r.payload[COL_END_STALE] || stale_column_r;
    s1_result = s1_data_r;
    if (s1_data_r.tag == CORE_CHANNEL) begin
      s1_result.payload = PAYLOAD_W'(channel_word);
    end else if (s1_data_r.tag == CORE_COL_END) begin
      s1_result.payload = end_payload;
    end
  end

  // Keep the stale flag of the column for its end entry, since suppressed channels leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stale_column_r <= 1'b0;
    end else if (s1_valid_r) begin
      if (s1_data_r.tag == CORE_COLUMN || s1_data_r.tag == CORE_COL_END) begin
        stale_column_r <= 1'b0;
      end else if (s1_data_r.tag == CORE_CHANNEL && s1_stale) begin
        stale_column_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s2_data_r <= s1_result;
    s2_drop_r <= (BUILD == BUILD_CONT) && (s1_data_r.tag == CORE_CHANNEL) && s1_suppress;
    s2_col_end_r <= (s1_data_r.tag == CORE_COL_END);
    s2_timeout_r <= (s1_data_r.tag == CORE_CHANNEL) && s1_channel.timeout;
    s2_stuck_r <= (s1_data_r.tag == CORE_CHANNEL) && s1_channel.stuck;
    s2_stale_r <= (s1_data_r.tag == CORE_CHANNEL) && s1_stale;
  end

  // ---------------------------------------------------------------------------
  // Output FIFO

  assign push = s2_valid_r && !s2_drop_r;
  assign pop  = o_c_valid && i_c_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) begin
        write_ptr_r <= (int'(write_ptr_r) == FIFO_DEPTH - 1) ? '0 : write_ptr_r + FIFO_PTR_W'(1);
      end
      if (pop) begin
        read_ptr_r <= (int'(read_ptr_r) == FIFO_DEPTH - 1) ? '0 : read_ptr_r + FIFO_PTR_W'(1);
      end
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(push) - (FIFO_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[write_ptr_r] <= s2_data_r;
    end
  end

  assign o_c_valid = (fifo_count_r != '0);

  // Count the column as its end entry leaves the pipeline
  assign o_cnt_stale = s2_valid_r && i_rst_n && !i_abort && s2_col_end_r
      && s2_data_r.payload[COL_END_STALE];
  // Select the head entry with a mux bounded to the FIFO depth
  always_comb begin
    o_c_data = fifo_r[0];
    for (int index = 1; index < FIFO_DEPTH; index++) begin
      if (int'(read_ptr_r) == index) begin
        o_c_data = fifo_r[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table RAM

  // Serve the scan last, and not in the cycle its previous answer is out,
  // because the request is still up then
  assign stream_read = s0_valid_r && (s0_data_r.tag == CORE_CHANNEL);
  assign port_busy   = init_busy_r || fin_grant || (mb_state_r != MB_IDLE) || stream_read;
  assign scan_serve  = i_rst_n && i_scan_req && !scan_valid_r && !port_busy;

  always_comb begin
    tab_en = 1'b0;
    tab_we = 1'b0;
    tab_addr = table_index(s0_channel.gain, s0_channel.ch);
    tab_wdata = mb_req_r.data;
    if (init_busy_r) begin
      tab_en = 1'b1;
      tab_we = 1'b1;
      tab_addr = init_addr_r;
      tab_wdata = 64'(PED_ENTRY_RESET);
    end else if (fin_grant) begin
      tab_en = fin_tab_en;
      tab_we = fin_tab_we;
      tab_addr = fin_tab_addr;
      tab_wdata = fin_tab_wdata;
    end else if (mb_state_r == MB_ACCESS) begin
      tab_en   = mb_table;
      tab_we   = mb_req_r.write;
      tab_addr = TABLE_ADDR_W'(mb_req_r.index);
    end else if (scan_serve) begin
      tab_en   = 1'b1;
      tab_addr = TABLE_ADDR_W'(i_scan_index);
    end else begin
      tab_en = stream_read;
    end
  end

  gr_ram_sp #(
      .WIDTH(64),
      .DEPTH(TABLE_DEPTH)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_en   (tab_en),
      .i_we   (tab_we),
      .i_addr (tab_addr),
      .i_wdata(tab_wdata),
      .o_rdata(tab_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_valid_r <= 1'b0;
    end else begin
      scan_valid_r <= scan_serve;
    end
  end

  // Report every entry written, by the fill, a finalization or the window
  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      table_write_r <= 1'b0;
    end else begin
      table_write_r <= tab_en && tab_we;
    end
  end

  assign o_scan_valid  = scan_valid_r;
  assign o_scan_data   = tab_rdata;
  assign o_table_write = table_write_r;

  // ---------------------------------------------------------------------------
  // Statistics

  gr_ped_stats #(
      .CHANNELS    (CHANNELS),
      .TABLE_ADDR_W(TABLE_ADDR_W)
  ) u_stats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hard_rst_n   (i_hard_rst_n),
      .i_control_write(stats_control_write),
      .i_control_data (mb_req_r.data),
      .i_mask_write   (stats_mask_write),
      .i_mask_data    (mb_req_r.data),
      .o_status       (stats_status),
      .o_mask         (stats_mask),
      .o_unfilled     (stats_unfilled),
      .o_running      (stats_running),
      .i_res_code     (res_r),
      .i_res_change   (res_change),
      .i_mode_change  (mode_change),
      .i_sample_valid (s0_valid_r && (s0_data_r.tag == CORE_CHANNEL)),
      .i_sample_dual  (mode_r != GAIN_MODE_EXTERNAL),
      .i_sample_ch    (s0_channel.ch),
      .i_sample_gain  (s0_channel.gain),
      .i_sample_code  (s0_channel.charge),
      .i_sample_other (s0_channel.other_code),
      .o_fin_request  (fin_request),
      .i_fin_grant    (fin_grant),
      .o_tab_en       (fin_tab_en),
      .o_tab_we       (fin_tab_we),
      .o_tab_addr     (fin_tab_addr),
      .o_tab_wdata    (fin_tab_wdata),
      .i_tab_rdata    (tab_rdata)
  );

  // ---------------------------------------------------------------------------
  // Indirect access, served between columns

  assign mb_table = (mb_req_r.target == IND_PED_TABLE) && (int'(mb_req_r.index) < ENTRIES);
  assign mb_counter = (mb_req_r.target == IND_CORE_COUNTERS) && (int'(mb_req_r.index) < CCNT_COUNT);
  assign mb_stats = (mb_req_r.target == IND_STATISTICS)
      && ((mb_req_r.index == STAT_INDEX_CONTROL) || (mb_req_r.index == STAT_INDEX_MASK)
          || ((mb_req_r.index == STAT_INDEX_UNFILLED) && !mb_req_r.write));
  assign mb_error = !(mb_table || mb_counter || mb_stats);
  assign stats_control_write = (mb_state_r == MB_ACCESS) && mb_stats && mb_req_r.write
      && (mb_req_r.index == STAT_INDEX_CONTROL);
  assign stats_mask_write = (mb_state_r == MB_ACCESS) && mb_stats && mb_req_r.write
      && (mb_req_r.index == STAT_INDEX_MASK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mb_state_r   <= MB_IDLE;
      mb_pending_r <= 1'b0;
      rsp_valid_r  <= 1'b0;
    end else begin
      rsp_valid_r <= 1'b0;
      if (i_mreq_valid) begin
        mb_pending_r <= 1'b1;
      end
      case (mb_state_r)
        MB_IDLE: begin
          if (mb_start) begin
            mb_state_r <= MB_ACCESS;
          end
        end
        MB_ACCESS: mb_state_r <= MB_RESPOND;
        MB_RESPOND: begin
          mb_state_r   <= MB_IDLE;
          mb_pending_r <= 1'b0;
          rsp_valid_r  <= 1'b1;
        end
        default:   mb_state_r <= MB_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mreq_valid) begin
      mb_req_r <= i_mreq_data;
    end
  end

  // Form the answer from the table, a counter or the statistics window
  always_ff @(posedge i_clk) begin
    if (mb_state_r == MB_RESPOND) begin
      rsp_data_r.error <= mb_error;
      rsp_data_r.data  <= '0;
      if (mb_error) begin
        rsp_data_r.data <= '0;
      end else if (mb_req_r.write) begin
        rsp_data_r.data <= mb_req_r.data;
      end else if (mb_table) begin
        rsp_data_r.data <= tab_rdata;
      end else if (mb_counter) begin
        rsp_data_r.data <= 64'(counter_value);
      end else if (mb_req_r.index == STAT_INDEX_CONTROL) begin
        rsp_data_r.data <= stats_status;
      end else if (mb_req_r.index == STAT_INDEX_MASK) begin
        rsp_data_r.data <= stats_mask;
      end else begin
        rsp_data_r.data <= stats_unfilled;
      end
    end
  end

  assign o_mrsp_valid = rsp_valid_r;
  assign o_mrsp_data  = rsp_data_r;

  // ---------------------------------------------------------------------------
  // Core counters, kept through a core soft reset

  always_comb begin
    counter_inc = '0;
    counter_inc[CCNT_COLUMNS] = s2_valid_r && s2_col_end_r;
    counter_inc[CCNT_TIMEOUTS] = s2_valid_r && s2_timeout_r;
    counter_inc[CCNT_STUCK] = s2_valid_r && s2_stuck_r;
    counter_inc[CCNT_EVENTS] = i_evt_built;
    counter_inc[CCNT_TRUNCATED] = i_evt_truncated;
    counter_inc[CCNT_PED_STALE] = s2_valid_r && s2_stale_r;
  end

  always_comb begin
    counter_value = '0;
    for (int index = 0; index < CCNT_COUNT; index++) begin
      if (int'(mb_req_r.index) == index) begin
        counter_value = counter_r[index];
      end
    end
  end

  for (genvar index = 0; index < CCNT_COUNT; index++) begin : g_counter
    logic clear;
    assign clear = (mb_state_r == MB_ACCESS) && mb_counter && mb_req_r.write
        && (int'(mb_req_r.index) == index);

    always_ff @(posedge i_clk) begin
      if (!i_hard_rst_n || clear) begin
        counter_r[index] <= '0;
      end else if (counter_inc[index] && counter_r[index] != '1) begin
        counter_r[index] <= counter_r[index] + COUNTER_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic accepted_channel_r;
  always_ff @(posedge i_clk) begin
    accepted_channel_r <= take && (i_c_data.tag == CORE_CHANNEL);
  end

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      (o_c_valid && !i_c_ready) |=> (o_c_valid && $stable(
      o_c_data
  )))
  else $error("gr_ped: output entry changed while stalled");

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (occupancy <= (FIFO_PTR_W + 1)'(FIFO_DEPTH)) && !(push && !pop && fifo_count_r == (FIFO_PTR_W + 1)'(FIFO_DEPTH)))
  else $error("gr_ped: output FIFO overflow");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_c_ready)
  else $error("gr_ped: input ready while in reset");

  a_channel_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && i_c_data.tag inside {CORE_CHANNEL, CORE_COL_END}) |-> in_column_r)
  else $error("gr_ped: channel or column end outside a column");

  a_half_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stats_running && accepted_channel_r) |-> !(take && i_c_data.tag == CORE_CHANNEL))
  else $error("gr_ped: two channels in a row during a statistics run");

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (init_busy_r || fin_grant || mb_state_r != MB_IDLE) |-> !(s0_valid_r && s0_data_r.tag == CORE_CHANNEL))
  else $error("gr_ped: table service meets a stream read");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mreq_valid |-> !mb_pending_r)
  else $error("gr_ped: request while another is pending");

  a_grant_stable :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      (fin_grant && fin_request) |=> (fin_grant || !fin_request))
  else $error("gr_ped: statistics lost the table port");

  a_known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_c_data.tag inside {CORE_EVENT, CORE_CONFIG, CORE_COLUMN, CORE_CHANNEL, CORE_COL_END}))
  else $error("gr_ped: unknown core stream tag");

  // Finalization of a full run before the next column
  a_final_before_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take && i_c_data.tag == CORE_COLUMN) |-> !fin_request)
  else $error("gr_ped: column taken while a statistics run waits for finalization");

  // Gain mode from the CONFIG entries only
  a_mode_from_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(take && i_c_data.tag == CORE_CONFIG) |=> $stable(
      mode_r
  ))
  else $error("gr_ped: gain mode changed without a CONFIG entry");

  a_mode_change_aborts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_change && stats_running) |=> !stats_running)
  else $error("gr_ped: statistics run survived a gain-mode change");

  // Table scan at the lowest priority
  a_scan_takes_idle_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_serve |-> !(init_busy_r || fin_grant || fin_tab_en || mb_state_r == MB_ACCESS
                       || stream_read))
  else $error("gr_ped: table scan took the port from another user");

  a_scan_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_serve |-> (tab_en && !tab_we && tab_addr == TABLE_ADDR_W'(i_scan_index)))
  else $error("gr_ped: scan served without its read");

  a_scan_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_scan_valid)
  else $error("gr_ped: scan served in reset");

  // Table entry of the picked gain
  a_index_by_gain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tab_en && !init_busy_r && !fin_grant && mb_state_r == MB_IDLE && !scan_serve) |->
      (tab_addr == table_index(
      s0_channel.gain, s0_channel.ch
  )))
  else $error("gr_ped: pedestal entry of the other gain read");
`endif

endmodule
