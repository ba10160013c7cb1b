Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Each finding below was fixed in the
architecture before the RTL was written. The last column names the test or
run that covers it; "open" means no test covers it yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - Window 1 with hits in two bunches and one accept: a frame with one
       BCID and no column boundary puts a channel in the wrong bunch, and a
       fully suppressed column vanishes.
     - A column word with the bunch offset and kept count precedes each
       column's channel words.
     - ``evb/*`` (column words and kept counts in every run), ``cont_top/window_3``, ``cont_top/overlap``
   * - DR-02
     - high
     - Pedestal run with every channel in high gain: low-gain buckets never
       fill and the run never ends.
     - The run takes a gain and a channel mask, each bucket stops at 2^K, the
       run ends when every enabled bucket is full or on abort, unfilled
       buckets are listed.
     - ``ped/control_cont``, ``ped/control_train``
   * - DR-03
     - high
     - Results drain only during the next column's ramp reset, so the last
       event of a quiet period never leaves.
     - The drain starts when the time run ends.
     - ``wilk/random_cont``, ``wilk/measure_cont``
   * - DR-04
     - high
     - Throttle held for 1 ms: overflow records and a resync's CONFIG entry
       have no ordered storage, so numbers skip or events overtake.
     - Overflow records are counted on the last queue entry; CONFIG entries
       have a reserved queue slot and replace an unsent one.
     - ``l1m/overflow``, ``l1m/sreset_overflow``, ``make model``
   * - DR-05
     - high
     - A core soft reset mid-frame: the early end-of-event and CRC are read
       as channel words by a receiver that frames by count.
     - A cut frame is padded to its announced count and closed with the
       truncation flag and a correct CRC.
     - ``uplink/core_cut``, ``uplink/starve``, ``uplink/mixed_a``
   * - DR-06
     - high
     - A bunch soft reset during the conversion of a column: the column is
       reopened while still being converted, and freed twice.
     - Soft reset is a handshake; the core aborts first, and no column is
       opened until it completes.
     - ``xdom/*``, ``colmgr/sreset``, ``l1m/sreset``, ``make model``
   * - DR-07
     - high
     - A core soft reset moves the return FIFO's write pointer backwards;
       the bunch side sees phantom entries.
     - Both sides of every crossing are cleared together inside the
       handshake.
     - ``xdom/*``, ``make model`` (``gr_xdom_clear.m``)
   * - DR-08
     - high
     - Pedestals measured at 12 bits, then a resync selects 10 bits: every
       channel is suppressed.
     - Codes are scaled to 12-bit weight after conversion; a resolution
       change aborts a statistics run.
     - ``wilk/random_cont`` (resolution change between columns), ``ped/control_cont``
   * - DR-09
     - high
     - Train build with four speculative columns: a fifth of later hits is
       lost before saturation is signalled.
     - Decision at the second bunch edge and immediate reuse, so two columns
       are speculative.
     - ``colmgr/basic``, ``colmgr/train_basic``, ``colmgr/train_saturation``,
       ``train_top/saturation``
   * - DR-10
     - high
     - An unsuppressed column needs about 145 cycles through one converter,
       so codes are overwritten or the uplink FIFO runs dry in a frame.
     - Two Gray converters, the next ramp starts after the drain, the reader
       has a guaranteed port slot and a 16-word FIFO.
     - ``evb/bunch_rate_cont``
   * - DR-11
     - medium
     - A 1 ms train at 5 MHz is 5,000 bunches, so two columns read the same
       BCID.
     - A wrap count in the spare bits of the BCID word.
     - ``l1m/train_full``, ``train_top/long``
   * - DR-12
     - medium
     - The chain readout in the bunch domain has no path to the train map in
       the core.
     - The core reader walks the map into the core-to-bunch FIFO.
     - ``evb/basic_train``, ``evb/slow_train``, ``dchain/late_words``,
       ``train_top/*``
   * - DR-13
     - medium
     - A statistics run needs two RAM accesses and a multiply per drained
       channel.
     - Squarer in its own stage, half-rate drain during statistics runs,
       sample counts in flops.
     - ``ped/precision_cont``
   * - DR-14
     - medium
     - A suppressed channel in the train map keeps the previous train's
       value.
     - A suppressed channel is written as zero with its hit bit clear.
     - ``ped/stream_train``, ``evb/masked_train``, ``train_top/suppression``
   * - DR-15
     - medium
     - An empty train writes no last column, so saturation never falls.
     - Saturation falls when the core reports the end of the train event.
     - ``evb/basic_train`` (0 columns), ``l1m/train_empty``,
       ``fcmd/train_directed``, ``train_top/smoke`` (chip without hits)
   * - DR-16
     - medium
     - An accept followed by a resync one bunch later is matched with the
       new settings, and an ECR renumbers it.
     - The whole decoded command stream is delayed by the capture pipeline.
     - ``fcmd/all``, ``cont_top/resync_latency``
   * - DR-17
     - medium
     - A soft-reset bit resets the I2C target during the ACK of its own
       write; an indirect access during a core reset never completes.
     - Soft-reset bits act after STOP; configuration is reset by the
       external reset only; an access in reset answers not-ready.
     - ``xdom/*`` (not-ready answer), ``cfg/train_indirect``, ``cfg/cont_all`` (soft-reset bits after STOP)
   * - DR-18
     - medium
     - Train conversion at 12 bits exceeds 139,000 cycles with 200 cycles of
       ramp overhead per run.
     - Reset and settle at most 120 cycles per run; ADC settling default at
       most 500 cycles.
     - ``wilk/measure_cont``, ``wilk/measure_train`` (82 cycles per run),
       ``train_top/full`` (135,523 core cycles)
   * - DR-19
     - medium
     - I2C at 400 kHz on a 5 MHz bunch clock misses the data valid time.
     - 100 kHz in the train build, 400 kHz in the continuous build, no clock
       stretching.
     - ``cfg/cont_all`` (400 kHz at 40 MHz), ``cfg/train_all`` (100 kHz at 5 MHz)
   * - DR-20
     - low
     - A 64-bit mask written as eight bytes, with a resync between bytes,
       loads half of it.
     - A boundary inside a write transaction is applied after its STOP.
     - ``cfg/cont_boundary``
   * - DR-21
     - low
     - The rms comes out 0.25 LSB off with a variance of four fractional
       bits.
     - Variance with eight fractional bits, rounded mean.
     - ``ped/precision_cont``

Second review
-------------

A second review of the plan and requirements found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-22
     - high
     - A discriminator pulse shorter than a bunch period falls between two
       samples and is lost (75 % of 50 ns pulses at 5 MHz).
     - A catch cell per channel holds the pulse until the next rising edge;
       the minimum pulse width and the double-pulse resolution are
       specified.
     - ``cells/cells_1``, ``trig/cont_all``, ``trig/train_all``, ``cont_top/trigger``
   * - DR-23
     - high
     - A train chip soft-reset while another chip reads out ignores the token
       as a wrong-phase edge and hangs the chain.
     - A chip answers the token in every phase, with an empty flagged record
       if it has no map, and closes its record before a soft reset.
     - ``make model`` (``gr_chain.m``), ``dchain/reset_token``,
       ``train_top/sreset_bunch``, ``train_top/sreset_core``
   * - DR-24
     - high
     - After a core soft reset the core runs with reset defaults until the
       next resync, because settings reach it only in CONFIG entries.
     - The applied settings snapshot is kept in the bunch domain and sent as
       the first CONFIG entry after every reset.
     - ``l1m/sreset``, ``cont_top/sreset_core``
   * - DR-25
     - medium
     - Pedestals measured at 8 bits lose their fraction; used at 12 bits
       every channel passes the threshold.
     - Each table entry records its resolution; a mismatch sets
       ``ped_stale`` and is counted.
     - ``ped/stream_cont``
   * - DR-26
     - medium
     - Synthesis merges the three copies of a triplicated register, and every
       check still passes.
     - Each copy is its own kept module; the netlist is checked for three
       flops per protected bit.
     - ``make tmr-check`` after ``make synth``
   * - DR-27
     - medium
     - Overflow records kept only as a count cannot give their BCIDs.
     - An 8-entry FIFO keeps each overflow record's number, BCID and flags;
       beyond it the record carries ``bcid_unknown``.
     - ``l1m/overflow``

Train build
-----------

The cases below were found while the train build's unit signals were fixed
and the chain protocol was model-checked (``doc/chain_protocol.rst``).

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-28
     - high
     - With ``ADC_SETTLE`` 0 and start-conversion right after the fall of
       start-acquisition, the train event is counted before the last two
       acquired bunches are decided, and a column committed after it is
       never converted.
     - The conversion waits until two bunches after acquisition ends.
     - ``fcmd/train_directed``, ``l1m/train_stream`` (assertion on late
       commits), ``train_top/smoke``
   * - DR-29
     - high
     - A token taken in the bunch clock in which a soft-reset handshake ends
       starts a map record after the clear has emptied the uplink FIFO.
     - No token is taken during a handshake or in its last bunch clock; it
       is kept and taken after.
     - ``make model`` (``gr_chain.m``), ``dchain/reset_token``
   * - DR-30
     - high
     - The token input is reset by a bunch soft reset, so a token that
       arrives during the handshake is lost and the chain hangs.
     - The pin samples and the kept token are reset by ``i_rst_n`` only.
     - ``make model`` (``gr_chain.m``), ``dchain/reset_token``,
       ``train_top/sreset_bunch``
   * - DR-31
     - medium
     - A chip whose conversion ends after the token has passed sends a
       no-map record, and its map goes out at the next token, after the
       next train was refused.
     - None in the design. The specification tells the DAQ to raise
       start-readout only after ``o_chip_sat`` of every chip has fallen.
     - ``train_top/no_map``

Trigger primitives
------------------

The trigger-primitive plan was reviewed before its RTL by working ordinary
operation, limits, mode changes and the budgets through it. Each finding was
fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-32
     - high
     - Words taken from an asynchronous FIFO, one per bunch, by tag: after
       the latency drops from 60 to 40 the head stays 20 entries late, the
       link sends only error words, and after 512 bunches stale tags alias
       and go out as valid. Enabling after a disabled spell or refilling
       after a bunch soft reset does the same.
     - A 64-entry tagged result array: the core writes the entry of bunch
       ``X`` at ``X + F``, the link reads entry ``(t - L) mod 64`` and sends
       it only when its tag is ``t - L``. A latency change acts at once, with
       error words for bunches already sent and no word sent twice.
     - ``cont_top/tp_latency``, ``cont_top/tp_sreset_bunch``,
       ``tplink/busy_3``, ``tplink/sparse_4``, ``xdom/*``
   * - DR-33
     - medium
     - Latency 69 with a 32-deep FIFO drops two entries in every 34, and
       latency 66 with a 64-bunch BCID history gives the wrong BCID after a
       BC0.
     - ``L`` is clamped to ``F + 3`` = 38 through 63, which the array and the
       BCID history both hold.
     - ``cont_top/tp_latency``, ``cfg/*`` (clamp), ``tplink/link_1``
   * - DR-34
     - medium
     - A bunch soft reset that stops the finalization while the crossings
       are stopped leaves slots uncleared, so later bunches add onto stale
       sums and go out without the error bit.
     - Finalization runs every bunch into the array, which nothing reads
       during the bunch soft reset. The tag check guards the first reads
       after it, and the array is left out of the handshake's clear.
     - ``cont_top/tp_sreset_bunch``, ``cont_top/tp_sreset_core``,
       ``tp/sreset``
   * - DR-35
     - medium
     - Sixteen channels of one cell close together and one of them closes
       again four cycles later into a full one-deep holding register, so a
       closure is lost although each channel fires once in two bunches.
     - A two-deep holding queue per channel, closures of energy 0 dropped,
       and the loss rule stated in closures.
     - ``tp/lost``, ``tp/lost_flood``, ``tp/offsets``, ``cont_top/tp_loss``,
       ``cont_top/tp_energy``
   * - DR-36
     - low
     - Every channel in cell 0 with 64 saturated pulses and ten short second
       pulses in the same bunch wraps the 14-bit sum.
     - The cell add saturates at 16,383.
     - ``tp/sum_saturate``, ``cont_top/tp_one_cell``

Review of release 1.0
---------------------

A review of release 1.0 worked soft resets in traffic and the cases that the
specification left open through the design. The fixes below changed the
specification first and the RTL after it.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-37
     - high
     - A core soft reset with events in the accept queue and an accept in
       every bunch of the handshake: ``soft_reset`` lands on a queued event
       that is older than the lost accepts, and ``CNT_SRESET_LOST``, taken
       from the gap at that frame alone, misses the accepts lost in the
       handshake.
     - The flag goes to the first frame accepted after every lost event,
       which is the first accept taken after a handshake that lost one. Every
       frame from the end of the handshake to the flagged frame adds its
       event-number gap to ``CNT_SRESET_LOST``.
     - ``cont_top/sreset_core_accepts``, ``cont_top/sreset_bunch_accepts``,
       ``train_top/sreset_flag_core``, ``train_top/sreset_flag_bunch``,
       ``l1m/sreset``, ``l1m/sreset_overflow``, ``uplink/core_cut``,
       ``uplink/mixed_a``, ``uplink/mixed_b``,
       ``formal_harness/harness_4``, ``make formal``
       (``formal_l1m_order``)
   * - DR-38
     - medium
     - An ECR between the last frame before a soft reset and the frame
       after it: the event number is below the expected one, the difference
       wraps, and the lost count saturates at 65,535.
     - A number below the expected one (a difference of 2^23 or more) is
       taken as a restart at 0 and adds its own number.
     - ``cont_top/ecr_sreset``, ``cont_top/sreset_ecr_accepts``,
       ``uplink/lost_jump``
   * - DR-39
     - low
     - A write of every bit of the statistics channel mask in the train
       build: the specification did not say what bits 63:36 read back.
     - Specified as the RTL already behaved: they read 0 and a write
       ignores them.
     - ``train_top/stats_mask``, ``ped/control_train``
   * - DR-40
     - low
     - ``AQ_LEVEL`` during a train conversion depends on how many stream
       entries the core holds beyond the crossing, which the specification
       did not bound, so a model cannot predict when it falls.
     - Specified that the core takes a COLUMN entry only when it starts that
       column's conversion, so it holds at most one beyond the crossing, and
       asserted in ``gr_wilk`` (``a_one_column_held``).
     - ``train_top/aq_level``, ``wilk/*``
   * - DR-41
     - high
     - Train build, a conversion start that falls inside a core soft-reset
       handshake: the train event is queued in ``gr_l1m``, whose queue a core
       soft reset keeps. The handshake ends in CONVERSION, so the map is
       lost, but the event is still streamed and converted after it, and its
       map waits in the uplink FIFO ahead of the next train's map.
     - A train event still queued when a handshake starts is dropped before
       its EVENT entry, and a conversion start during a handshake or in its
       last bunch clock queues none. Both release the train's columns.
     - ``l1m/train_sreset``, ``l1m/train_sreset_stream``,
       ``l1m/train_sreset_overflow``, ``l1m/train_mix``; no top-level run
       places the conversion start inside a handshake
   * - DR-42
     - medium
     - Routed ``gr_cont_top`` of release 1.0: 64,536 of 153,127 cells are
       hold buffers, because the clock uncertainty of both clocks, jitter
       included, applied to hold checks as well as setup.
     - Each clock has its own hold uncertainty of 10 ps for skew and
       on-chip variation, and the setup figures are unchanged. The stock
       buffer cap of the hold repair is kept.
     - ``make pnr`` (hold-buffer rows of the results table)
   * - DR-43
     - medium
     - The proof of events in accept order with consecutive numbers was
       bounded at depth 10 from reset, shorter than one latency, and the
       deeper run started from one fill pattern.
     - ``gr_l1m`` takes its queue and overflow depths as parameters, and the
       proof runs unbounded by k-induction at four queue slots with the
       queue's structural invariants as helper assertions, each with its
       simulator twin and a planted fault.
     - ``make formal`` (``formal_l1m_order_small``), ``make formal-faults``

Fine time stamps
----------------

The plan for fine time stamps was reviewed before its RTL by working it
through the units it touches and recomputing its budgets. Each finding was
fixed in the plan. The runs named below are planned: they run on
``gr_cont_top`` with the interpolator selected, each against the model, and
the unit testbench ``dv/units/fine`` runs ``gr_fine`` alone.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-44
     - high
     - R = 8, latency 1 and a calibration pulse on all 64 channels with
       small charges: the charge run ends near count 30, and the column
       drains while about eight hit registers are still unread, so those
       channels go out as 0x800.
     - A column is drained only when ``gr_fine`` reports its bunch
       complete, and the results wait in the capture banks meanwhile.
     - ``cont_top/fine_latency1``, ``cont_top/fine_burst``,
       ``wilk/interp_dr44``, ``fine/burst_guard``
   * - DR-45
     - high
     - The reference register latches the bunch edge 1 ns before the
       discriminator flops sample it, and a hit 0.5 ns after the reference
       edge goes to bunch ``n`` in ``gr_trig`` but only to bunch ``n + 1``
       in a one-sided guard, so column ``n`` has a hit and no stamp.
     - A two-sided guard of 32 units: a hit within the guard on either side
       of a reference edge is written for both bunches, and stamps span -32
       to 339.
     - ``cont_top/fine_edge``, ``cont_top/fine_random``,
       ``fine/edge_both_sides``
   * - DR-46
     - high
     - A register is cleared and a new edge latches 1 ns later, so its
       ready line is never seen low, and a rule that waits for a low line
       never selects the register again.
     - A hold-off of five cycles after each select, after which a high
       ready line is a new edge, and the clear and latch timing specified.
     - ``cont_top/fine_clear_edge``, ``cont_top/fine_full_reg``,
       ``fine/clear_edge``, ``fine/full_reg``
   * - DR-47
     - high
     - One read per cycle with the clear tied to the current select: the
       clear hits the register being sampled, whose edge is lost, and the
       register sampled before it is never cleared.
     - ``o_fine_clear_sel`` trails ``o_fine_sel`` by one cycle, so a
       register is always sampled before it is cleared and reads and
       clears pipeline at one per cycle.
     - ``cont_top/fine_random``, ``cont_top/fine_burst``,
       ``cont_top/fine_clear_edge``, ``fine/random``
   * - DR-48
     - medium
     - A burst of 64 channels inside the guard makes 128 writes. With
       drains holding the port and back-to-back short conversions, reads
       start after about 190 cycles, when their bunches have left a
       16-entry history and an 8-bit count is near its wrap (a read at age
       256 extends to age 0).
     - An eight-entry write queue so that reads go on during drains, port
       turns between the drain and the writes, 9-bit counts with the read
       age asserted at most 480, a 32-bunch history, and the budgets
       restated (burst read within about 75 cycles, edge to write below
       about 320).
     - ``cont_top/fine_burst``, ``cont_top/fine_latency1``,
       ``fine/burst_guard``, ``fine/overload``

The review found the 12-bit field wide enough for the two-sided range.

.. list-table:: Runs of the fine time stamps
   :header-rows: 1
   :widths: 25 75

   * - Run
     - What it covers
   * - ``cont_top/fine_random``
     - random hits and accepts, every stamp compared within one unit
   * - ``cont_top/fine_edge``
     - hits within one core period of a bunch edge on both sides
   * - ``cont_top/fine_burst``
     - an edge on every channel in one bunch, inside the guard
   * - ``cont_top/fine_clear_edge``
     - an edge just after the clear of its register
   * - ``cont_top/fine_full_reg``
     - a second edge while its register is full
   * - ``cont_top/fine_lock``
     - lock loss and relock in the middle of a run
   * - ``cont_top/fine_time_src``
     - ``TIME_SRC`` changed both ways with events in flight
   * - ``cont_top/fine_latency1``
     - latency 1 with short charge runs while drains run back to back
   * - ``cont_top/fine_sreset_bunch``
     - a bunch soft reset alone in traffic, with an access in the first
       cycle after it
   * - ``cont_top/fine_sreset_core``
     - a core soft reset alone in traffic, with an access in the first
       cycle after it
   * - ``cont_top/fine_reset``
     - ``i_rst_n`` in traffic
   * - ``cont_top/fine_random_state``
     - a random start state
   * - ``cont_top/fine_tp``
     - the trigger-primitive link enabled as well
   * - ``fine/*``
     - ``gr_fine`` alone against an interpolator model (``make test-unit
       UNIT=fine``)

Automatic gain selection
------------------------

The plan for automatic gain selection was reviewed before its RTL by working
it through the CONFIG entry, ``gr_wilk``, ``gr_ped``, ``gr_evb``,
``gr_cfg``, the analog contract, the statistics run, the soft resets and
the train build, and by recomputing its budgets. Each finding that held was
fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-49
     - high as reported
     - AUTO and 10 bits are loaded at run start, then a core soft reset
       comes in traffic. If the core's settings returned to their reset
       values, every later event would convert in EXTERNAL until the next
       resync.
     - Already prevented: the first CONFIG entry after every soft reset
       repeats the last one sent to the core, and ``GAIN_CTRL`` is part of
       it. The runs check that the first event after each soft reset still
       converts in AUTO.
     - ``cont_top/gain_sreset_core``, ``cont_top/gain_sreset_bunch``,
       ``train_top/gain_sreset``
   * - DR-50
     - high
     - A low-gain statistics run in AUTO during beam, then a resync loads
       EXTERNAL with the resolution unchanged. The run goes on, the
       low-gain bucket takes only the channels the analog half switched for
       large signals, and finalization writes a wrong pedestal, rms and
       threshold for the low gain.
     - A CONFIG entry that changes the mode aborts the run with its flag,
       as a resolution change does. The specification states that
       pedestals measured in EXTERNAL and in the dual modes are not
       interchangeable.
     - ``cont_top/gain_stats_abort``, ``ped/gain_mode_abort``
   * - DR-51
     - low
     - The train figure of 134,352 cycles left out the ADC settling, the
       handshake and the crossings that the 139,000-cycle target includes.
     - The figure is restated from the measured full-memory conversion
       plus at most one drain cycle per column. The pick adds no drain
       cycle.
     - ``train_top/gain_full`` (``make train-full``)
   * - DR-52
     - low
     - The storage figure counted only the 12-bit codes and left out the
       synchronizers, the flags and the second code on the drain path.
     - Restated as about 17 flops per channel plus a second 12-bit code on
       the drain path to ``gr_ped``.
     - ``make synth`` (register counts of both tops)

.. list-table:: Runs of automatic gain selection
   :header-rows: 1
   :widths: 25 75

   * - Run
     - What it covers
   * - ``cont_top/gain_switch``
     - the switch level at every resolution, on and off the 8-bit step,
       with high-gain codes one below, at and one above it
   * - ``cont_top/gain_overflow``
     - a high-gain overflow with the low gain in range, and an overflow of
       both gains
   * - ``cont_top/gain_cmp_faults``
     - a stuck comparator and a comparator that never fires, of each gain
   * - ``cont_top/gain_modes``
     - each of the four modes
   * - ``cont_top/gain_random``
     - random traffic in AUTO with charges spanning both gains
   * - ``cont_top/gain_mode_change``
     - the mode changed with events in flight, alone and at the same
       boundary as a resolution change
   * - ``cont_top/gain_stats``
     - a statistics run of each gain in AUTO
   * - ``cont_top/gain_stats_abort``
     - a statistics run aborted by a mode change
   * - ``cont_top/gain_suppression``
     - suppression with different thresholds per gain in AUTO
   * - ``cont_top/gain_sreset_bunch``, ``cont_top/gain_sreset_core``
     - each soft reset alone in traffic in AUTO, an access in the first
       cycle after it, and the first event after it converted in AUTO
   * - ``cont_top/gain_interp``
     - the interpolator as time source together with AUTO
   * - ``train_top/gain_full``
     - a full memory at 12 bits in AUTO, converted within 139,000 core
       cycles and read out within 4 ms
   * - ``train_top/gain_saturation``
     - saturation in the middle of a train in AUTO
   * - ``train_top/gain_chain``
     - the four-chip chain in AUTO with random trains and modes
   * - ``train_top/gain_sreset``
     - each soft reset alone in a train in AUTO, the next train converted
       in AUTO
   * - ``wilk/gain_*``, ``ped/gain_*``
     - the conversion unit and the pedestal unit alone


Readback signatures
-------------------

The plan for the readback signatures and upset counters was reviewed before
its RTL by working upsets, writes, polls and resets through the walkers,
the table crossing, the compares and the counters of both builds. Each
finding was fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 7 7 36 30 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-53
     - high
     - An upset of the register walker's CRC state, or of a table result
       while the crossing holds it, gives one wrong pass. Compared against
       the reference, that pass alone declares a fault that the chip does not
       have.
     - A fault is declared only when two compared passes in a row give the
       same value and it differs from the reference. A single wrong pass
       between right ones never declares one.
     - ``cont_top/sig_walker``, ``train_top/sig_flips``
   * - DR-54
     - high
     - Two copies of one shadow bit upset in the same bunch clock change the
       voted shadow. The register signature reads the register file, not the
       shadows, so the setting in use is wrong and nothing shows it.
     - Every bunch clock the voted shadows, the CONFIG snapshot and the
       applied ``CTRL`` are compared with what the next boundary would load.
       A difference outside a write's window sets ``SHADOW_ERR`` and counts
       in ``CNT_SHADOW_ERR``. A double upset of a register bit is found by the
       register signature within three passes.
     - ``cont_top/sig_double_shadow``, ``cont_top/sig_double_reg``,
       ``train_top/sig_double``
   * - DR-55
     - high
     - The reference is written before a settings change, or right after it
       while a pass of the old image is still on its way. Two passes of the
       new image then differ from the reference and a fault is declared for a
       change that was wanted.
     - A data byte written into an image suspends its compare. The compare
       resumes only at the end of a transaction that writes its reference or
       sets its enable, forgets the previous pass and compares only passes
       that start after that end. The table compare carries the restart as an
       epoch in every result.
     - ``cont_top/sig_settings``, ``cont_top/sig_stats``,
       ``train_top/sig_writes``, ``train_top/sig_stats``
   * - DR-56
     - medium
     - In the train build a reader polls ``REG_CRC_PASSES`` over the slow
       bus. If every transaction discarded the pass in progress, a poll would
       discard every pass and the count would never advance.
     - Only the ACK of a data byte written to an address of the register
       image discards the pass. Reads, register address bytes and data bytes
       to other addresses discard nothing.
     - ``train_top/sig_poll``, ``cont_top/sig_settings``
   * - DR-57
     - medium
     - An upset just before a bunch edge makes the copies disagree for less
       than the settling time of the compare. Counting the disagreement
       straight into the counter could leave it half updated.
     - The disagreement of each group is ORed into one flop, passed through a
       second flop and then counted, so an upset adds one or nothing and never
       a partial value.
     - ``cont_top/sig_two_upsets``, ``cfg/cont_sig_shadow``,
       ``cfg/train_sig_shadow``, ``cfg/cont_upset``, ``cfg/train_upset``
