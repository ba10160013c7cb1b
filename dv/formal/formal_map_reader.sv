// Train map reader proof harness

module formal_map_reader
  import gr_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int COLUMNS = 2,
    parameter int DROP_BOUND = 4,
    parameter int STALL_MAX = 3,
    localparam int SLOTS = CHANNELS * COLUMNS,
    localparam int DEPTH = SLOTS + COLUMNS,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int MAP_W = 2 + 2 * CODE_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_drop,

    input logic                                           i_start,
    input logic          [CHAIN_NCOL_W-1:0]               i_ncol,
    input chain_header_t                                  i_header,
    input chain_eoe_t                                     i_eoe,
    input logic          [     COLUMNS-1:0][CHANNELS-1:0] i_written,
    input gain_mode_e                                     i_gain_mode,
    input logic          [       DEPTH-1:0][   MAP_W-1:0] i_map,

    input logic i_u_ready
);

  localparam int WORDS = 2 + COLUMNS + 2 * SLOTS;
  localparam upw_t DROP_WORD = '{sof: 1'b0, eof: 1'b1, data: '0};

  typedef logic [$clog2(WORDS + 2)-1:0] count_t;
  typedef logic [7:0] age_t;

  // Items of the reader, in its own encoding
  localparam logic [2:0] ITEM_NONE = 3'd0;
  localparam logic [2:0] ITEM_HEADER = 3'd1;
  localparam logic [2:0] ITEM_EOE = 3'd2;
  localparam logic [2:0] ITEM_BCID = 3'd3;
  localparam logic [2:0] ITEM_TIME = 3'd4;
  localparam logic [2:0] ITEM_CHARGE = 3'd5;
  localparam logic [2:0] ITEM_END = 3'd6;

  typedef struct packed {
    logic [2:0] item;
    count_t index;
    count_t ch;
  } place_t;

  logic [1:0] edges_r = '0;
  logic started;
  logic rst_n;

  // Reader ports
  logic busy;
  logic rd_take;
  logic [ADDR_W-1:0] rd_addr;
  logic [MAP_W-1:0] rd_data;
  logic u_valid;
  upw_t u_data;
  logic pop;

  // Map RAM model, one edge for the address and one for the data
  logic take_r;
  logic [ADDR_W-1:0] addr_r;
  logic [MAP_W-1:0] rdata_r;

  // Map followed by the harness
  logic open_r;
  count_t popped_r;
  count_t issued_r;
  count_t total;
  logic drop_prev_r;
  logic drop_rise;
  logic drop_taken;
  logic dropped_r;
  count_t cap_r;
  age_t age_r;
  logic ready_kept_r;
  age_t stall_r;
  logic [CHAIN_NCOL_W-1:0] ncol_r;
  chain_header_t header_r;
  chain_eoe_t eoe_r;
  logic [COLUMNS-1:0][CHANNELS-1:0] written_r;
  gain_mode_e gain_mode_r;
  logic [DEPTH-1:0][MAP_W-1:0] map_r;
  upw_t expected;

  // Hold the reader in reset for the first two edges
  always_ff @(posedge i_clk) if (edges_r != 2'd2) edges_r <= edges_r + 2'd1;

  assign started = edges_r == 2'd2;
  assign rst_n   = started && i_rst_n;

  gr_evb_map_reader #(
      .CHANNELS(CHANNELS),
      .COLUMNS (COLUMNS)
  ) u_reader (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_abort    (i_abort),
      .i_drop     (i_drop),
      .i_start    (i_start),
      .i_ncol     (i_ncol),
      .i_header   (i_header),
      .i_eoe      (i_eoe),
      .i_written  (i_written),
      .i_gain_mode(i_gain_mode),
      .o_busy     (busy),
      .o_rd_take  (rd_take),
      .o_rd_addr  (rd_addr),
      .i_rd_data  (rd_data),
      .o_u_valid  (u_valid),
      .i_u_ready  (i_u_ready),
      .o_u_data   (u_data)
  );

  assign pop = u_valid && i_u_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) take_r <= 1'b0;
    else take_r <= rd_take;
    addr_r <= rd_addr;
    if (take_r) rdata_r <= (int'(addr_r) < DEPTH) ? i_map[addr_r] : '0;
  end

  assign rd_data = rdata_r;

  // Place of word k of the map in the reader's order
  function automatic place_t place_of(count_t k);
    count_t n;
    count_t rest;
    place_t place;
    n = count_t'(i_ncol);
    rest = k - n - count_t'(2);
    place = '{item: ITEM_NONE, index: '0, ch: '0};
    if (k == count_t'(0)) begin
      place.item = ITEM_HEADER;
    end else if (k == count_t'(1)) begin
      place.item = ITEM_EOE;
    end else if (k < n + count_t'(2)) begin
      place.item  = ITEM_BCID;
      place.index = k - count_t'(2);
    end else if (k < total) begin
      place.index = rest / count_t'(2 * CHANNELS);
      place.ch = rest % count_t'(2 * CHANNELS);
      place.item = (place.ch < count_t'(CHANNELS)) ? ITEM_TIME : ITEM_CHARGE;
      if (place.ch >= count_t'(CHANNELS)) place.ch = place.ch - count_t'(CHANNELS);
    end
    return place;
  endfunction

  // RAM address that word k reads
  function automatic count_t address_of(count_t k);
    place_t place;
    place = place_of(k);
    return (place.item == ITEM_BCID) ? count_t'(SLOTS) + place.index
        : place.index * count_t'(CHANNELS) + place.ch;
  endfunction

  // Word k of the map as it must enter the FIFO
  function automatic upw_t expected_word(count_t k);
    place_t place;
    map_word_t slot;
    chain_data_t data;
    upw_t word;
    place = place_of(k);
    slot = map_word_t'(i_map[address_of(k)]);
    word = '{sof: 1'b0, eof: k == total - count_t'(1), data: '0};
    case (place.item)
      ITEM_HEADER: word = '{sof: 1'b1, eof: 1'b0, data: word_t'(i_header)};
      ITEM_EOE: word.data = word_t'(i_eoe);
      ITEM_BCID: word.data = word_t'(slot[$bits(chain_bcid_t)-1:0]);
      default: begin
        data = '{gain_mode: i_gain_mode, hit: slot.hit, gain: slot.gain, code: '0};
        data.code = (place.item == ITEM_TIME) ? slot.time_code : slot.charge;
        if (!i_written[place.index][place.ch]) begin
          data.hit  = 1'b0;
          data.gain = 1'b0;
          data.code = '0;
        end
        word.data = word_t'(data);
      end
    endcase
    return word;
  endfunction

  // Word k of the map, or the end of a cut map after a drop
  function automatic upw_t word_at(count_t k);
    return (dropped_r && k == cap_r - count_t'(1)) ? DROP_WORD : expected_word(k);
  endfunction

  assign total = count_t'(2) + count_t'(i_ncol) * count_t'(1 + 2 * CHANNELS);
  assign expected = word_at(popped_r);

  // Note a rise of the drop that comes while the reader still issues words of
  // the map and not its own eof in this cycle
  always_ff @(posedge i_clk) begin
    if (!rst_n) drop_prev_r <= 1'b0;
    else drop_prev_r <= i_drop;
  end

  assign drop_rise = i_drop && !drop_prev_r;
  assign drop_taken = rst_n && !i_abort && open_r && !dropped_r && drop_rise
      && u_reader.item_r != ITEM_NONE && !(u_reader.issue && u_reader.issue_eof);

  // Follow the map from its start to the eof that leaves the reader
  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort) begin
      open_r <= 1'b0;
      dropped_r <= 1'b0;
    end else if (i_start) begin
      open_r <= 1'b1;
      dropped_r <= 1'b0;
    end else begin
      if (pop && u_data.eof) begin
        open_r <= 1'b0;
        dropped_r <= 1'b0;
      end else if (drop_taken) begin
        dropped_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort || i_start) begin
      popped_r <= '0;
      issued_r <= '0;
    end else begin
      popped_r <= popped_r + count_t'(pop);
      issued_r <= issued_r + count_t'(u_reader.issue);
    end
  end

  // Words issued up to and including the end of a cut map
  always_ff @(posedge i_clk) begin
    if (drop_taken) cap_r <= issued_r + count_t'(u_reader.issue) + count_t'(1);
  end

  // Count the edges since the drop, and whether ready stayed high since
  always_ff @(posedge i_clk) begin
    if (drop_taken) begin
      age_r <= age_t'(1);
      ready_kept_r <= i_u_ready;
    end else begin
      if (age_r != '1) age_r <= age_r + age_t'(1);
      ready_kept_r <= ready_kept_r && i_u_ready;
    end
  end

  // Count the edges with ready high and no word taken
  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort || i_start || pop || !i_u_ready || !open_r) stall_r <= '0;
    else if (stall_r != '1) stall_r <= stall_r + age_t'(1);
  end

  // Keep the map of the last edge
  always_ff @(posedge i_clk) begin
    ncol_r <= i_ncol;
    header_r <= i_header;
    eoe_r <= i_eoe;
    written_r <= i_written;
    gain_mode_r <= i_gain_mode;
    map_r <= i_map;
  end

`ifdef FORMAL
  // Start a map only on an idle reader, and hold the map and the RAM while it is read
  always_comb begin
    assume (int'(i_ncol) <= COLUMNS);
    if (rst_n && i_start) assume (!busy);
    if (started && busy) begin
      assume (i_ncol == ncol_r && i_header == header_r && i_eoe == eoe_r);
      assume (i_written == written_r && i_gain_mode == gain_mode_r && i_map == map_r);
    end
  end

  always_comb begin
    if (started) begin
      p_busy : assert (busy == open_r);
      p_quiet : assert (open_r || (!u_valid && !rd_take));
      p_word : assert (!(pop && open_r) || u_data == expected);
      p_no_read : assert (!(rst_n && dropped_r) || !rd_take);
      p_drop_bound : assert (!(open_r && dropped_r && ready_kept_r) || age_r <= age_t'(DROP_BOUND));
      p_progress : assert (stall_r <= age_t'(STALL_MAX));
    end
  end

  // Strengthen the induction: the words issued, on their way and in the
  // buffer are the map's words in order, and the issue side stands at the next word
  logic [2:0] item;
  place_t next_place;
  place_t s1_place;
  count_t s1_word;
  count_t s2_word;
  logic item_legal;
  logic s1_legal;
  logic s2_legal;
  logic buffer_legal;

  assign item = u_reader.item_r;
  assign next_place = place_of(issued_r);
  assign s1_word = issued_r - count_t'(1);
  assign s1_place = place_of(s1_word);
  assign s2_word = issued_r - count_t'(1) - count_t'(u_reader.s1_valid_r);

  always_comb begin
    item_legal = 1'b1;
    case (item)
      ITEM_NONE: if (open_r && issued_r != (dropped_r ? cap_r : total)) item_legal = 1'b0;
      ITEM_END: if (!dropped_r || issued_r != cap_r - count_t'(1)) item_legal = 1'b0;
      default: begin
        if (dropped_r || !open_r || item != next_place.item) item_legal = 1'b0;
        if (item inside {ITEM_BCID, ITEM_TIME, ITEM_CHARGE} && count_t'(u_reader.index_r) != next_place.index)
          item_legal = 1'b0;
        if (item inside {ITEM_TIME, ITEM_CHARGE} && (u_reader.ch_r != ch_t'(next_place.ch)
            || count_t'(u_reader.base_r) != next_place.index * count_t'(CHANNELS)))
          item_legal = 1'b0;
      end
    endcase
  end

  always_comb begin
    s1_legal = 1'b1;
    if (u_reader.s1_valid_r) begin
      if (dropped_r && s1_word == cap_r - count_t'(1)) begin
        if (u_reader.s1_item_r != ITEM_END || !u_reader.s1_eof_r) s1_legal = 1'b0;
      end else begin
        if (u_reader.s1_item_r != s1_place.item || u_reader.s1_eof_r != (s1_word == total - count_t'(1)))
          s1_legal = 1'b0;
        if (s1_place.item inside {ITEM_BCID, ITEM_TIME, ITEM_CHARGE} && count_t'(u_reader.s1_index_r) != s1_place.index)
          s1_legal = 1'b0;
        if (s1_place.item inside {ITEM_TIME, ITEM_CHARGE} && u_reader.s1_ch_r != ch_t'(s1_place.ch))
          s1_legal = 1'b0;
      end
      if (take_r != (u_reader.s1_item_r inside {ITEM_BCID, ITEM_TIME, ITEM_CHARGE})) s1_legal = 1'b0;
      if (take_r && count_t'(addr_r) != address_of(s1_word)) s1_legal = 1'b0;
    end else if (take_r) begin
      s1_legal = 1'b0;
    end
    s2_legal = !u_reader.s2_valid_r || u_reader.s2_out == word_at(s2_word);
  end

  logic [2:0] buffer_count;
  logic [1:0] buffer_head;
  logic [1:0] buffer_tail;
  upw_t buffer[4];

  assign buffer_count = u_reader.u_obuf.count_r;
  assign buffer_head = u_reader.u_obuf.head_r;
  assign buffer_tail = u_reader.u_obuf.tail_r;
  for (genvar slot = 0; slot < 4; slot++) begin : g_buffer
    assign buffer[slot] = u_reader.u_obuf.buffer_r[slot];
  end

  always_comb begin
    buffer_legal = buffer_count <= 3'(4) && buffer_tail == buffer_head + 2'(buffer_count);
    for (int slot = 0; slot < 4; slot++) begin
      if (3'(slot) < buffer_count && buffer[2'(buffer_head + 2'(slot))] != word_at(popped_r + count_t'(slot)))
        buffer_legal = 1'b0;
    end
  end

  // Edges until the next word leaves, and until the end of a cut map leaves,
  // with ready high
  age_t next_left;
  age_t drop_left;
  logic [2:0] pending;

  assign pending = 3'(u_reader.pending);

  always_comb begin
    if (buffer_count != '0) next_left = age_t'(0);
    else if (u_reader.s2_valid_r) next_left = age_t'(1);
    else if (u_reader.s1_valid_r) next_left = age_t'(2);
    else next_left = age_t'(3);
    if (item == ITEM_END) drop_left = age_t'((pending == 3'(4)) ? 4 : 3);
    else if (u_reader.s1_valid_r && s1_word == cap_r - count_t'(1))
      drop_left = age_t'((buffer_count + 3'(u_reader.s2_valid_r) > 3'(2)) ? buffer_count + 3'(u_reader.s2_valid_r) : 3'(2));
    else if (u_reader.s2_valid_r && s2_word == cap_r - count_t'(1))
      drop_left = age_t'((buffer_count > 3'(1)) ? buffer_count : 3'(1));
    else drop_left = age_t'(buffer_count - 3'(1));
  end

  always_comb begin
    if (started) begin
      q_stall : assert (!open_r ? stall_r == '0 : stall_r + next_left <= age_t'(STALL_MAX));
      q_drop_time : assert (!(open_r && dropped_r && ready_kept_r) || (age_r != '0 && age_r + drop_left <= age_t'(DROP_BOUND)));
      q_idle : assert (open_r || (item == ITEM_NONE && !u_reader.s1_valid_r && !u_reader.s2_valid_r
          && buffer_count == '0 && !dropped_r));
      q_pending : assert (pending <= 3'(4));
      q_count : assert (!open_r || (issued_r == popped_r + count_t'(u_reader.pending)
          && popped_r < (dropped_r ? cap_r : total)));
      q_item : assert (item_legal);
      q_s1 : assert (s1_legal);
      q_s2 : assert (s2_legal);
      q_buffer : assert (buffer_legal);
      q_cap : assert (!dropped_r || (cap_r <= total && cap_r >= count_t'(2) && issued_r >= cap_r - count_t'(1)));
      q_prev : assert (u_reader.drop_prev_r == drop_prev_r);
    end
  end
`else
  // Check the same in the simulator
  a_busy :
  assert property (@(posedge i_clk) disable iff (!started) busy == open_r)
  else $error("formal_map_reader: busy %0d while the map is %s", busy, open_r ? "open" : "closed");

  a_quiet :
  assert property (@(posedge i_clk) disable iff (!started) !open_r |-> !u_valid && !rd_take)
  else $error("formal_map_reader: word or RAM read outside a map");

  a_word :
  assert property (@(posedge i_clk) disable iff (!started) (pop && open_r) |-> u_data == expected)
  else $error("formal_map_reader: word %0d is %09h, expected %09h", $sampled(popped_r), $sampled(u_data),
              $sampled(expected));

  a_no_read :
  assert property (@(posedge i_clk) disable iff (!rst_n) dropped_r |-> !rd_take)
  else $error("formal_map_reader: RAM read after the drop");

  a_drop_bound :
  assert property (@(posedge i_clk) disable iff (!started)
      (open_r && dropped_r && ready_kept_r) |-> age_r <= age_t'(DROP_BOUND))
  else $error("formal_map_reader: end of a cut map still held %0d edges after the drop", age_r);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!started) stall_r <= age_t'(STALL_MAX))
  else $error("formal_map_reader: no word for %0d edges with ready high", stall_r);
`endif

endmodule
