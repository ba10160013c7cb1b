// Uplink framer testbench

`timescale 1ns / 1ps

module tb_uplink;
  import gr_pkg::*;

  localparam int STIM_WORDS = 1 << 16;
  localparam int MAX_FRAMES = 2048;
  localparam int FIFO_DEPTH = UPLINK_FIFO_DEPTH;
  localparam int SYNC_DELAY = 2;
  localparam int LEVEL_W = $clog2(UPLINK_FIFO_DEPTH) + 1;
  localparam int FAR = 1000;

  // DUT ports
  logic clk;
  logic rst_n;
  logic hard_rst_n;
  logic u_valid;
  logic u_ready;
  upw_t u_data;
  logic [LEVEL_W-1:0] u_level;
  logic throttle;
  logic [7:0] gap;
  logic hold;
  logic cut;
  logic sreset_done;
  word_t up_data;
  logic idle;
  logic cnt_frame;
  logic cnt_trunc;
  logic lost_valid;
  logic [15:0] lost_count;

  gr_uplink u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_hard_rst_n (hard_rst_n),
      .i_u_valid    (u_valid),
      .o_u_ready    (u_ready),
      .i_u_data     (u_data),
      .i_u_level    (u_level),
      .i_throttle   (throttle),
      .i_gap        (gap),
      .i_hold       (hold),
      .i_cut        (cut),
      .i_sreset_done(sreset_done),
      .o_up_data    (up_data),
      .o_idle       (idle),
      .o_cnt_frame  (cnt_frame),
      .o_cnt_trunc  (cnt_trunc),
      .o_lost_valid (lost_valid),
      .o_lost_count (lost_count)
  );

  // Bunch clock
  initial begin
    clk = 1'b0;
    forever #12.5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Frames from the stimulus file

  logic [31:0] stim[STIM_WORDS];
  int frame_count;
  int frame_base[MAX_FRAMES];

  function automatic int frame_length(int frame);
    return int'(stim[frame_base[frame]]);
  endfunction

  function automatic word_t frame_word(int frame, int index);
    return stim[frame_base[frame]+2+index];
  endfunction

  function automatic word_t frame_crc(int frame);
    return stim[frame_base[frame]+1];
  endfunction

  function automatic word_t cut_crc(int frame, int kept);
    return stim[frame_base[frame]+2+frame_length(frame)+kept-2];
  endfunction

  // CRC register after the words, from zero and without the final inversion
  function automatic word_t crc_raw(word_t words[$]);
    word_t state;
    state = '0;
    foreach (words[index]) begin
      for (int byte_index = 3; byte_index >= 0; byte_index--) begin
        state ^= 32'(words[index][8*byte_index+:8]);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          state = state[0] ? (state >> 1) ^ 32'hEDB8_8320 : state >> 1;
        end
      end
    end
    return state;
  endfunction

  // Give a frame another event number. Header 0 and the low bits in its end
  // of event change, so every stored CRC changes by the CRC of that difference,
  // because every CRC of the frame covers the same number of words.
  function automatic void renumber(int frame, evnum_t evnum);
    word_t delta[$];
    word_t head0;
    word_t crc_delta;
    int length;
    length = frame_length(frame);
    head0 = frame_word(frame, 0);
    delta.push_back(head0 ^ {head0[31:EVNUM_W], evnum});
    repeat (length - 2) delta.push_back('0);
    delta.push_back(32'(head0[15:0] ^ evnum[15:0]));
    crc_delta = crc_raw(delta);
    stim[frame_base[frame]+2] = {head0[31:EVNUM_W], evnum};
    stim[frame_base[frame]+2+length-1] ^= delta[length-1];
    stim[frame_base[frame]+1] ^= crc_delta;
    for (int kept = 2; kept < length; kept++) begin
      stim[frame_base[frame]+2+length+kept-2] ^= crc_delta;
    end
  endfunction

  function automatic word_t cut_eoe(int frame);
    eoe_word_t eoe;
    eoe = '{
        marker: EOE_MARKER,
        hit_count: '0,
        truncated: 1'b1,
        conv_error: 1'b0,
        data_lost: 1'b0,
        evnum: frame_word(frame, 0) [15:0]
    };
    return word_t'(eoe);
  endfunction

  task automatic load_frames(string path, int limit);
    int offset;
    for (int index = 0; index < STIM_WORDS; index++) stim[index] = 'x;
    $readmemh(path, stim);
    if ($isunknown(stim[0])) $fatal(1, "tb_uplink: no frames in %s", path);
    frame_count = int'(stim[0]);
    if (limit > 0 && limit < frame_count) frame_count = limit;
    if (frame_count > MAX_FRAMES) $fatal(1, "tb_uplink: too many frames");
    offset = 1;
    for (int frame = 0; frame < frame_count; frame++) begin
      frame_base[frame] = offset;
      if ($isunknown(stim[offset]) || frame_length(frame) < 3) begin
        $fatal(1, "tb_uplink: frame %0d malformed in %s", frame, path);
      end
      offset += 2 + 2 * frame_length(frame) - 2;
    end
    $display("tb_uplink: %0d frames from %s", frame_count, path);
  endtask

  // ---------------------------------------------------------------------------
  // Settings

  int throttle_percent;
  bit starve_mode;
  bit cut_mode;
  bit bx_reset_mode;
  bit gap_exact_mode;
  bit gap_random;
  bit jump_mode;
  int release_max;
  int max_cycles;

  // ---------------------------------------------------------------------------
  // FIFO model: entries become visible SYNC_DELAY cycles after they are written

  upw_t fifo_data[$];
  int fifo_time[$];
  int cycle;
  bit fifo_stop;
  bit pop_pending;

  function automatic int visible_count();
    int count;
    count = 0;
    foreach (fifo_time[index]) begin
      if (cycle - fifo_time[index] >= SYNC_DELAY) count++;
    end
    return count;
  endfunction

  // Producer position and pacing
  int push_frame;
  int push_index;
  int release_at;
  int starve_left;
  int floor_frame;

  // ---------------------------------------------------------------------------
  // Monitor

  bit in_frame;
  int frame;
  int position;
  int kept;
  bit real_words;
  bit disturbed;
  int idle_run;
  bit gap_clean;
  int next_frame;
  bit lost_pending;
  evnum_t expect_evnum;

  int errors;
  int frames_done;
  int frames_cut;
  int frames_dropped;
  int lost_checks;
  int lost_clamped;
  int lost_below;
  int lost_later;
  int lost_frames;
  int jumps;
  int exact_gaps;
  int resets_done;

  function automatic void fail(string message);
    errors++;
    $error("tb_uplink: cycle %0d: %s", cycle, message);
  endfunction

  // Check one word from the DUT, with the pulses that go with it. The flow
  // controls still hold the values the DUT sampled for this word.
  function automatic void check_word(word_t word);
    bit pulses_expected;
    bit lost_expected;
    int gap_min;
    pulses_expected = 1'b0;
    lost_expected = 1'b0;
    gap_min = (gap == 0) ? 1 : int'(gap);

    if (!in_frame) begin
      if (word == IDLE_WORD) begin
        idle_run++;
        if (!idle) fail("o_idle low on an idle word");
      end else begin
        if (next_frame >= frame_count) begin
          fail($sformatf("word %08h after the last frame", word));
          return;
        end
        if (word != frame_word(next_frame, 0)) begin
          fail($sformatf(
               "word %08h is neither idle nor header 0 of frame %0d (%08h)",
               word,
               next_frame,
               frame_word(
                   next_frame, 0
               )
               ));
          return;
        end
        lost_expected = lost_pending;

        // Start of frame
        frame = next_frame;
        in_frame = 1'b1;
        position = 1;
        kept = 1;
        real_words = 1'b1;
        disturbed = 1'b0;
        if (idle) fail("o_idle high on header 0");
        if (throttle) fail("frame started under throttle");
        if (hold) fail("frame started under hold");
        if (cut) fail("frame started during a cut");
        if (idle_run < gap_min) begin
          fail($sformatf("%0d idle words before frame %0d, gap %0d", idle_run, frame, gap));
        end
        if (gap_exact_mode && gap_clean) begin
          if (idle_run != gap_min) begin
            fail($sformatf(
                 "%0d idle words before frame %0d, expected exactly %0d", idle_run, frame, gap_min
                 ));
          end
          exact_gaps++;
        end

        // Count the gap of every frame up to the one with the soft-reset flag.
        // A number below the expected one counts from 0.
        if (lost_pending) begin
          evnum_t difference;
          evnum_t skipped;
          logic [15:0] expected_lost;
          header1_t head1;
          difference = evnum_t'(word) - expect_evnum;
          skipped = difference[EVNUM_W-1] ? evnum_t'(word) : difference;
          expected_lost = (skipped > 24'hFFFF) ? 16'hFFFF : skipped[15:0];
          if (!lost_valid) fail("no lost count at a frame after a soft reset");
          else if (lost_count != expected_lost) begin
            fail($sformatf("lost count %0d, expected %0d (event %06h after %06h)", lost_count,
                           expected_lost, evnum_t'(word), expect_evnum - evnum_t'(1)));
          end
          lost_checks++;
          if (skipped > 24'hFFFF) lost_clamped++;
          if (difference[EVNUM_W-1]) lost_below++;
          if (lost_frames != 0) lost_later++;
          lost_frames++;
          head1 = header1_t'(frame_word(frame, 1));
          if (head1.flags.soft_reset) begin
            lost_pending = 1'b0;
            lost_frames  = 0;
          end
        end
        expect_evnum = evnum_t'(word) + 1;
        if (gap_random) gap = 8'($urandom_range(6));
      end
    end else if (position < frame_length(frame)) begin
      if (idle) fail("o_idle high inside a frame");

      // Real words, then fill words, then the end of event
      if (real_words && word == frame_word(frame, position)) begin
        kept = position + 1;
      end else begin
        real_words = 1'b0;
        if (position < frame_length(frame) - 1) begin
          if (word != FILL_WORD) begin
            fail($sformatf(
                 "frame %0d word %0d: %08h, expected %08h or fill",
                 frame,
                 position,
                 word,
                 frame_word(
                     frame, position
                 )
                 ));
          end
        end else if (word != cut_eoe(frame)) begin
          fail($sformatf(
               "frame %0d end of event %08h, expected %08h or %08h",
               frame,
               word,
               frame_word(
                   frame, position
               ),
               cut_eoe(
                   frame
               )
               ));
        end
      end
      position++;
    end else begin
      header1_t header1;
      word_t expected;
      bit truncated;

      // CRC word
      header1   = header1_t'(frame_word(frame, 1));
      truncated = kept < frame_length(frame);
      expected  = truncated ? cut_crc(frame, kept) : frame_crc(frame);
      if (kept < 2) fail($sformatf("frame %0d cut inside its headers", frame));
      if (truncated && !disturbed)
        fail($sformatf("frame %0d cut after %0d words without a cause", frame, kept));
      if (word != expected) begin
        fail($sformatf(
             "frame %0d CRC %08h, expected %08h (zlib, %0d real words)", frame, word, expected, kept
             ));
      end
      if (!idle) fail("o_idle low on the CRC word");
      pulses_expected = 1'b1;
      if (!cnt_frame) fail("no frame count pulse");
      if (cnt_trunc != (header1.flags.truncated || truncated)) fail("wrong truncated pulse");
      frames_done++;
      if (truncated) frames_cut++;
      in_frame   = 1'b0;
      idle_run   = 0;
      gap_clean  = 1'b1;
      next_frame = (frame + 1 > floor_frame) ? frame + 1 : floor_frame;
      frames_dropped += next_frame - frame - 1;
      if (frames_done % 100 == 0) begin
        $display("tb_uplink: %0d frames checked, %0d cut, %0d dropped", frames_done, frames_cut,
                 frames_dropped);
      end
    end

    if (!pulses_expected && (cnt_frame || cnt_trunc)) begin
      fail("counter pulse outside a CRC word");
    end
    if (lost_valid && !lost_expected) fail("lost count pulse on a frame after the soft-reset flag");
  endfunction

  // ---------------------------------------------------------------------------
  // Soft-reset sequences

  typedef enum int {
    SEQ_NONE,
    SEQ_HOLD,
    SEQ_WAIT_IDLE,
    SEQ_STOP,
    SEQ_CUT,
    SEQ_RELEASE
  } seq_e;

  seq_e seq;
  bit   seq_bx;
  int   seq_wait;
  int   next_reset;

  // Drop everything in the FIFO and the frame being written into it
  function automatic void flush_fifo();
    fifo_data.delete();
    fifo_time.delete();
    if (push_index > 0) begin
      push_frame++;
      push_index = 0;
    end
    floor_frame = push_frame;
    if (!in_frame && next_frame < floor_frame) begin
      frames_dropped += floor_frame - next_frame;
      next_frame = floor_frame;
    end
    if (jump_mode && floor_frame < frame_count) jump_evnum(floor_frame);
  endfunction

  // Number the first frame after the soft reset far from the last one: just
  // past and exactly at the largest gap of 16 bits, below the last number as
  // after an event-counter reset, and far above
  function automatic void jump_evnum(int frame);
    evnum_t evnum;
    case (jumps % 6)
      0: evnum = expect_evnum + evnum_t'(24'h01_0000);
      1: evnum = expect_evnum + evnum_t'(24'h00_FFFF);
      2: evnum = '0;
      3: evnum = expect_evnum - evnum_t'($urandom_range(1000, 2));
      4: evnum = evnum_t'($urandom_range(40000, 1));
      default: evnum = expect_evnum + evnum_t'($urandom_range(24'hFF_0000, 24'h02_0000));
    endcase
    renumber(frame, evnum);
    jumps++;
  endfunction

  function automatic void step_sequence();
    sreset_done = 1'b0;
    case (seq)
      SEQ_NONE: begin
        if ((cut_mode || bx_reset_mode) && cycle >= next_reset) begin
          seq_bx = bx_reset_mode && (!cut_mode || $urandom_range(1) == 1);
          hold = 1'b1;
          seq = seq_bx ? SEQ_WAIT_IDLE : SEQ_HOLD;
          seq_wait = $urandom_range(3, 1);
        end
      end
      SEQ_HOLD: begin
        if (--seq_wait == 0) begin
          fifo_stop = 1'b1;
          seq = SEQ_STOP;
          seq_wait = $urandom_range(8, 1);
        end
      end
      SEQ_WAIT_IDLE: begin
        if (idle && !in_frame) begin
          fifo_stop = 1'b1;
          seq = SEQ_STOP;
          seq_wait = $urandom_range(3, 1);
        end
      end
      SEQ_STOP: begin
        if (--seq_wait == 0) begin
          cut = 1'b1;
          if (seq_bx) rst_n = 1'b0;
          flush_fifo();
          seq = SEQ_CUT;
          seq_wait = $urandom_range(5, 2);
        end
      end
      SEQ_CUT: begin
        if (--seq_wait == 0) begin
          cut = 1'b0;
          rst_n = 1'b1;
          fifo_stop = 1'b0;
          seq = SEQ_RELEASE;
          seq_wait = $urandom_range(3, 1);
        end
      end
      SEQ_RELEASE: begin
        if (--seq_wait == 0) begin
          hold = 1'b0;
          sreset_done = 1'b1;
          lost_pending = 1'b1;
          resets_done++;
          seq = SEQ_NONE;
          next_reset = cycle + $urandom_range(1500, 200);
        end
      end
      default: seq = SEQ_NONE;
    endcase
    if (hold) gap_clean = 1'b0;
    if (seq_bx && !rst_n) begin
      in_frame = 1'b0;
      idle_run = FAR;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Producer

  function automatic void produce();
    int burst;
    if (push_frame >= frame_count) return;
    if (push_index == 0 && cycle < release_at) return;

    // Stall inside a frame now and then
    if (starve_mode && starve_left == 0 && push_index > 0 && $urandom_range(199) == 0) begin
      starve_left = $urandom_range(20, 1);
    end
    if (starve_left > 0) begin
      starve_left--;
      return;
    end

    burst = gap_exact_mode ? FIFO_DEPTH : $urandom_range(4, 1);
    while (burst > 0 && fifo_data.size() < FIFO_DEPTH && push_frame < frame_count) begin
      upw_t word;
      word.data = frame_word(push_frame, push_index);
      word.sof  = push_index == 0;
      word.eof  = push_index == frame_length(push_frame) - 1;
      fifo_data.push_back(word);
      fifo_time.push_back(cycle);
      burst--;
      push_index++;
      if (push_index == frame_length(push_frame)) begin
        push_frame++;
        push_index = 0;
        release_at = cycle + (gap_exact_mode ? 0 : $urandom_range(release_max));
        break;
      end
    end
  endfunction

  // Drive the FIFO outputs from the model
  function automatic void drive_fifo();
    int visible;
    visible = visible_count();
    u_valid = !fifo_stop && visible > 0;
    u_data  = (fifo_data.size() > 0) ? fifo_data[0] : upw_t'('0);
    u_level = LEVEL_W'(visible);
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop: check and drive on the falling edge

  always @(negedge clk) begin
    if (hard_rst_n) begin
      cycle++;

      // The DUT read the head at the rising edge
      if (pop_pending) begin
        if (fifo_data.size() == 0) fail("read from an empty FIFO");
        else begin
          void'(fifo_data.pop_front());
          void'(fifo_time.pop_front());
        end
      end

      // Check the word sent at the rising edge
      if (rst_n) check_word(up_data);

      // Change the flow controls
      step_sequence();
      if (throttle_percent > 0 && $urandom_range(99) < 5) begin
        throttle = $urandom_range(99) < throttle_percent;
      end
      if (throttle) gap_clean = 1'b0;
      if (gap_random && !gap_exact_mode && $urandom_range(299) == 0) gap = 8'($urandom_range(8));

      // Fill the FIFO and present its head
      produce();
      drive_fifo();

      // Note what can starve the frame in progress; only the starve run
      // leaves the FIFO empty on purpose
      if (in_frame && position < frame_length(
              frame
          ) && (cut || fifo_stop || (starve_mode && !u_valid))) begin
        disturbed = 1'b1;
      end

      // Take the DUT's read decision once the inputs settle
      #1;
      pop_pending = u_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    string path;
    int frames_limit;

    if (!$value$plusargs("frames_file=%s", path)) path = "dv/tests/cases/uplink_frames.hex";
    if (!$value$plusargs("frames=%d", frames_limit)) frames_limit = 0;
    if (!$value$plusargs("throttle=%d", throttle_percent)) throttle_percent = 0;
    if (!$value$plusargs("release=%d", release_max)) release_max = 20;
    starve_mode = $test$plusargs("starve");
    cut_mode = $test$plusargs("cut");
    bx_reset_mode = $test$plusargs("bxreset");
    gap_exact_mode = $test$plusargs("gap_exact");
    gap_random = $test$plusargs("gap_random");
    jump_mode = $test$plusargs("jump");

    load_frames(path, frames_limit);
    max_cycles = 400 * frame_count + 20000;
    $display(
        "tb_uplink: throttle %0d%%, starve %0d, cut %0d, bx reset %0d, exact gap %0d, jumps %0d",
        throttle_percent, starve_mode, cut_mode, bx_reset_mode, gap_exact_mode, jump_mode);

    // Quiet inputs, then both resets
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    hard_rst_n = 1'b0;
    u_valid = 1'b0;
    u_data = '0;
    u_level = '0;
    throttle = 1'b0;
    gap = 8'($urandom_range(3));
    hold = 1'b0;
    cut = 1'b0;
    sreset_done = 1'b0;
    fifo_stop = 1'b0;
    pop_pending = 1'b0;
    push_frame = 0;
    push_index = 0;
    release_at = 0;
    starve_left = 0;
    floor_frame = 0;
    in_frame = 1'b0;
    idle_run = FAR;
    gap_clean = 1'b0;
    next_frame = 0;
    lost_pending = 1'b0;
    lost_clamped = 0;
    lost_below = 0;
    lost_later = 0;
    lost_frames = 0;
    jumps = 0;
    expect_evnum = '0;
    seq = SEQ_NONE;
    next_reset = $urandom_range(600, 100);
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    hard_rst_n = 1'b1;

    // Run until every frame is sent or dropped
    while (!(next_frame >= frame_count && !in_frame) && cycle < max_cycles) @(posedge clk);
    repeat (5) @(posedge clk);

    if (cycle >= max_cycles)
      fail($sformatf("watchdog: frame %0d of %0d after %0d cycles", next_frame, frame_count, cycle
           ));
    if (frames_done == 0) fail("no frame checked");
    if (starve_mode && frames_cut == 0) fail("no frame was padded in the starve run");
    if ((cut_mode || bx_reset_mode) && lost_checks == 0) fail("no lost count was checked");
    if (gap_exact_mode && exact_gaps == 0) fail("no gap was checked exactly");
    if (jump_mode && lost_clamped < 3)
      fail($sformatf("only %0d lost counts clamped", lost_clamped));
    if (jump_mode && lost_below < 2)
      fail($sformatf("only %0d numbers below the expected one", lost_below));
    if ((cut_mode || bx_reset_mode) && lost_later == 0)
      fail("no frame counted after the first one of a soft reset");

    $display("tb_uplink: %0d frames, %0d cut, %0d dropped", frames_done, frames_cut,
             frames_dropped);
    $display(
        "tb_uplink: %0d soft resets, %0d lost counts (%0d clamped, %0d below, %0d later), %0d exact gaps",
        resets_done, lost_checks, lost_clamped, lost_below, lost_later, exact_gaps);
    if (errors == 0) $display("PASS: tb_uplink");
    else $display("FAIL: tb_uplink, %0d errors", errors);
    $finish;
  end

endmodule
