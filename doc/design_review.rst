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
   * - DR-32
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
   * - DR-33
     - medium
     - An ECR between the last frame before a soft reset and the frame
       after it: the event number is below the expected one, the difference
       wraps, and the lost count saturates at 65,535.
     - A number below the expected one (a difference of 2^23 or more) is
       taken as a restart at 0 and adds its own number.
     - ``cont_top/ecr_sreset``, ``cont_top/sreset_ecr_accepts``,
       ``uplink/lost_jump``
   * - DR-34
     - low
     - A write of every bit of the statistics channel mask in the train
       build: the specification did not say what bits 63:36 read back.
     - Specified as the RTL already behaved: they read 0 and a write
       ignores them.
     - ``train_top/stats_mask``, ``ped/control_train``
   * - DR-35
     - low
     - ``AQ_LEVEL`` during a train conversion depends on how many stream
       entries the core holds beyond the crossing, which the specification
       did not bound, so a model cannot predict when it falls.
     - Specified that the core takes a COLUMN entry only when it starts that
       column's conversion, so it holds at most one beyond the crossing, and
       asserted in ``gr_wilk`` (``a_one_column_held``).
     - ``train_top/aq_level``, ``wilk/*``
   * - DR-36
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
