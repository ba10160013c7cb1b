// Table signature walker

module gr_tabcrc
  import gr_pkg::*;
#(
    parameter build_e BUILD = BUILD_CONT,
    parameter int CHANNELS = CONT_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_rst_n,

    // Pedestal table scan
    output logic                   o_ped_scan_req,
    output logic [PED_INDEX_W-1:0] o_ped_scan_index,
    input  logic                   i_ped_scan_valid,
    input  logic [PED_ENTRY_W-1:0] i_ped_scan_data,

    // Trigger-primitive settings scan
    output logic [TP_SCAN_INDEX_W-1:0] o_tp_scan_index,
    input  logic [      TP_SCAN_W-1:0] i_tp_scan_data,

    // Writes into the image
    input logic i_ped_write,
    input logic i_tp_write,

    // Messages to the crossing
    output logic     o_msg_valid,
    input  logic     i_msg_ready,
    output tab_msg_t o_msg,

    // Restart epoch
    input logic i_epoch
);

  localparam int BYTE_W = 8;
  localparam int ENTRIES = GAINS * CHANNELS;
  localparam int ENTRY_BYTES = PED_ENTRY_W / BYTE_W;
  localparam int WORD_BYTES = TP_SCAN_W / BYTE_W;
  localparam int TP_WORDS = (BUILD == BUILD_CONT) ? TP_SCAN_WORDS : 0;
  localparam int PED_BYTES = ENTRIES * ENTRY_BYTES;
  localparam int IMAGE_BYTES = PED_BYTES + TP_WORDS * WORD_BYTES;
  localparam int POSITION_W = $clog2(IMAGE_BYTES);
  localparam int LEFT_W = $clog2(ENTRY_BYTES + 1);
  localparam int FETCH_W = PED_INDEX_W + 1;

  typedef enum logic [1:0] {
    WALK_PASS  = 2'd0,
    WALK_HOLD  = 2'd1,
    WALK_OFFER = 2'd2
  } walk_state_e;

  // Pass
  walk_state_e walk_state_r;
  logic pass_epoch_r;
  sig_t crc_r;
  sig_t crc_next;
  sig_t result_r;
  logic [POSITION_W-1:0] position_r;
  logic in_ped;
  logic fold;
  logic last_byte;
  logic [BYTE_W-1:0] fold_byte;
  logic covered_write;
  logic restart;
  logic handover;
  logic start_pass;

  // Pedestal entries
  logic [PED_ENTRY_W-1:0] entry_r;
  logic [LEFT_W-1:0] entry_left_r;
  logic [PED_ENTRY_W-1:0] next_r;
  logic next_valid_r;
  logic load_entry;
  logic [FETCH_W-1:0] fetch_index_r;
  logic req_r;
  logic [PED_INDEX_W-1:0] req_index_r;
  logic discard_r;
  logic issue;
  logic capture;

  // Settings words
  logic [TP_SCAN_INDEX_W-1:0] tp_index_r;

  // Messages
  logic pending_write_r;
  logic msg_valid_r;
  tab_msg_t msg_r;
  logic offer_valid;
  logic load_write;
  logic load_result;

  // ---------------------------------------------------------------------------
  // Pass control

  // Restart a pass in progress on a covered write. A finished result still
  // describes a complete image, so a write leaves it waiting, and only a new
  // epoch or a core soft reset drops it. A result already offered stays offered.
  assign covered_write = i_ped_write || i_tp_write;
  assign restart = (covered_write && walk_state_r == WALK_PASS) || (i_epoch != pass_epoch_r);
  assign handover = (walk_state_r == WALK_OFFER) && offer_valid && i_msg_ready;
  assign start_pass = !i_rst_n || restart || handover;

  assign in_ped = (int'(position_r) < PED_BYTES);
  assign fold = (walk_state_r == WALK_PASS) && (!in_ped || (entry_left_r != '0));
  assign last_byte = fold && (int'(position_r) == IMAGE_BYTES - 1);

  // Take the byte from the entry, or the low then the high byte of a settings word
  always_comb begin
    if (in_ped) begin
      fold_byte = entry_r[BYTE_W-1:0];
    end else if (position_r[0]) begin
      fold_byte = i_tp_scan_data[2*BYTE_W-1:BYTE_W];
    end else begin
      fold_byte = i_tp_scan_data[BYTE_W-1:0];
    end
  end

  assign crc_next = sig_byte(crc_r, fold_byte);

  always_ff @(posedge i_clk) begin
    if (start_pass) begin
      walk_state_r <= WALK_PASS;
      pass_epoch_r <= i_epoch;
      crc_r <= SIG_INIT;
      position_r <= '0;
    end else if (load_result) begin
      walk_state_r <= WALK_OFFER;
    end else if (fold) begin
      crc_r <= crc_next;
      position_r <= position_r + POSITION_W'(1);
      if (last_byte) begin
        walk_state_r <= WALK_HOLD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_byte) begin
      result_r <= ~crc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Pedestal entries, one fetched ahead of the one being folded

  assign issue = !start_pass && (walk_state_r == WALK_PASS) && !req_r && !next_valid_r
      && (int'(fetch_index_r) < ENTRIES);
  assign capture = i_ped_scan_valid && req_r && !discard_r && !start_pass;
  assign load_entry = in_ped && next_valid_r && ((entry_left_r == '0)
      || (entry_left_r == LEFT_W'(1) && fold));

  // Hold a request with its index until it is served, also across a restart,
  // and drop the entry that answers a request of an abandoned pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      if (i_ped_scan_valid) begin
        req_r <= 1'b0;
        discard_r <= 1'b0;
      end else if (issue) begin
        req_r <= 1'b1;
      end else if (req_r && start_pass) begin
        discard_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_index_r <= PED_INDEX_W'(fetch_index_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_pass) begin
      fetch_index_r <= '0;
      next_valid_r  <= 1'b0;
      entry_left_r  <= '0;
    end else begin
      if (issue) begin
        fetch_index_r <= fetch_index_r + FETCH_W'(1);
      end
      if (capture) begin
        next_valid_r <= 1'b1;
      end else if (load_entry) begin
        next_valid_r <= 1'b0;
      end
      if (load_entry) begin
        entry_left_r <= LEFT_W'(ENTRY_BYTES);
      end else if (fold && in_ped) begin
        entry_left_r <= entry_left_r - LEFT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      next_r <= i_ped_scan_data;
    end
    if (load_entry) begin
      entry_r <= next_r;
    end else if (fold && in_ped) begin
      entry_r <= entry_r >> BYTE_W;
    end
  end

  assign o_ped_scan_req   = req_r;
  assign o_ped_scan_index = req_index_r;

  // ---------------------------------------------------------------------------
  // Settings words. The scan answers the index of the previous cycle, so the
  // index moves on after each low byte and the high byte still sees its word.

  always_ff @(posedge i_clk) begin
    if (start_pass) begin
      tp_index_r <= '0;
    end else if (fold && !in_ped && !position_r[0]) begin
      tp_index_r <= tp_index_r + TP_SCAN_INDEX_W'(1);
    end
  end

  assign o_tp_scan_index = tp_index_r;

  // ---------------------------------------------------------------------------
  // Messages. A pending write report goes first. A message once offered stays
  // until the crossing takes it. A core soft reset withdraws an offered result
  // with the walker's other state, and keeps a write report, which takes the
  // hard reset only.

  assign offer_valid = msg_valid_r && (msg_r.write || i_rst_n);
  assign load_write = !msg_valid_r && pending_write_r;
  assign load_result = !msg_valid_r && !pending_write_r && !covered_write && i_rst_n && !restart
      && (walk_state_r == WALK_HOLD);

  always_ff @(posedge i_clk) begin
    if (!i_hard_rst_n) begin
      pending_write_r <= 1'b0;
      msg_valid_r <= 1'b0;
    end else begin
      if (covered_write) begin
        pending_write_r <= 1'b1;
      end else if (load_write) begin
        pending_write_r <= 1'b0;
      end
      if (offer_valid && i_msg_ready) begin
        msg_valid_r <= 1'b0;
      end else if (!offer_valid) begin
        msg_valid_r <= load_write || load_result;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_write) begin
      msg_r.write <= 1'b1;
      msg_r.epoch <= i_epoch;
      msg_r.signature <= '0;
    end else if (load_result) begin
      msg_r.write <= 1'b0;
      msg_r.epoch <= pass_epoch_r;
      msg_r.signature <= result_r;
    end
  end

  assign o_msg_valid = offer_valid;
  assign o_msg = msg_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  // Longest pass with the table port idle, from the specification
  localparam int PASS_LIMIT = (BUILD == BUILD_CONT) ? 1200 : 620;

  int pass_cycles;
  int wait_cycles;
  int requests;
  int folds;
  int entry_index;
  int next_index;
  int word_index;

  // Follow the pass, the entry in each buffer and the cycles the port kept a request waiting
  always_ff @(posedge i_clk) begin
    if (start_pass) begin
      pass_cycles <= 0;
      wait_cycles <= 0;
      requests <= 0;
      folds <= 0;
    end else begin
      pass_cycles <= pass_cycles + 1;
      if (req_r && !i_ped_scan_valid) begin
        wait_cycles <= wait_cycles + 1;
      end
      if (issue) begin
        requests <= requests + 1;
      end
      if (fold) begin
        folds <= folds + 1;
      end
    end
    word_index <= int'(o_tp_scan_index);
    if (capture) begin
      next_index <= int'(req_index_r);
    end
    if (load_entry) begin
      entry_index <= next_index;
    end
  end

  // Image bytes in order: entries by index, least significant byte first, then the words
  a_ped_byte_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fold && in_ped) |->
      (int'(position_r) == entry_index * ENTRY_BYTES + ENTRY_BYTES - int'(entry_left_r)))
  else $error("gr_tabcrc: image byte %0d from entry %0d", position_r, entry_index);

  a_tp_byte_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fold && !in_ped) |-> (word_index == (int'(position_r) - PED_BYTES) / 2))
  else $error("gr_tabcrc: image byte %0d from the wrong settings word", position_r);

  a_fetch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_entry |-> (next_index * ENTRY_BYTES == int'(position_r) + int'(entry_left_r)))
  else $error("gr_tabcrc: entry %0d loaded at image byte %0d", next_index, position_r);

  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_byte |-> (pass_cycles - (wait_cycles - requests) <= PASS_LIMIT))
  else
    $error(
        "gr_tabcrc: pass of %0d cycles with the port idle", pass_cycles - wait_cycles + requests
    );

  // One result per pass, after every byte of the image
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_result |-> (folds == IMAGE_BYTES) ##1 (walk_state_r == WALK_OFFER))
  else $error("gr_tabcrc: result after %0d bytes", folds);

  a_next_pass_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (handover && !restart) |=> (walk_state_r == WALK_PASS && position_r == '0))
  else $error("gr_tabcrc: no new pass after the result was taken");

  // Qualify with the sampled reset as well, because disable iff sees the reset
  // already released at the edge that ends a reset of one cycle
  a_offer_is_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (walk_state_r == WALK_OFFER && i_rst_n) |-> (o_msg_valid && !o_msg.write))
  else $error("gr_tabcrc: walker waits for a result that is not offered");

  a_report_first :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      load_result |-> !pending_write_r && !covered_write)
  else $error("gr_tabcrc: result offered ahead of a write report");

  a_write_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (covered_write && walk_state_r == WALK_PASS) |=> (walk_state_r == WALK_PASS && position_r == '0))
  else $error("gr_tabcrc: covered write without a restart");

  a_write_reported :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) covered_write |=> pending_write_r)
  else $error("gr_tabcrc: covered write without a report");

  // Valid and ready
  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_msg_valid && !i_msg_ready) |=> (o_msg_valid && $stable(
      o_msg
  )))
  else $error("gr_tabcrc: message changed or withdrawn before it was taken");

  a_report_kept :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n)
      (o_msg_valid && o_msg.write && !i_msg_ready) |=> (o_msg_valid && $stable(
      o_msg
  )))
  else $error("gr_tabcrc: write report changed or withdrawn before it was taken");

  a_no_result_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_hard_rst_n) !i_rst_n |-> !(o_msg_valid && !o_msg.write))
  else $error("gr_tabcrc: result offered during a core soft reset");

  a_scan_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ped_scan_req && !i_ped_scan_valid) |=> (o_ped_scan_req && $stable(
      o_ped_scan_index
  )))
  else $error("gr_tabcrc: scan request dropped before it was served");

  a_scan_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ped_scan_req |-> (int'(o_ped_scan_index) < ENTRIES))
  else $error("gr_tabcrc: scan of entry %0d", o_ped_scan_index);
`endif

endmodule
