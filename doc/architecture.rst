Gustavia-ROC architecture
=========================

Gustavia-ROC reads a SiPM front end through an analog column memory. Hits are
captured every bunch into speculative columns, kept columns wait in a latency
buffer until an accept claims them or their time runs out, and claimed columns
are converted by a Wilkinson ADC, corrected for pedestals and sent out as
framed events. The same units build two chips. The continuous build
(``gr_cont_top``) has 64 channels and 32 columns and sends frames on a 32-bit
uplink. The train build (``gr_train_top``) has 36 channels and 16 columns,
keeps every column of a bunch train and reads out over a daisy-chained
single line. Build parameters select the channel count, the column count and
the build. A unit's logic for one build only is removed by a generate on the
build parameter. Both tops instantiate ``gr_core``, which holds every unit
except the readout, and add their own readout unit to it (``gr_uplink`` in
the continuous build, ``gr_dchain`` in the train build). ``gr_core`` has the
same ports in both builds, because a port cannot depend on a parameter, and
it ties the other build's readout outputs to 0.

.. code-block:: text

                   bunch domain (40 / 5 MHz)                 |     core domain (384 MHz)
                                                             |
   i_fcmd ---> gr_fcmd --(delayed commands, TS, BCID)--+     |
                                                       v     |
   i_disc ---> gr_trig --(hits of bunch k)--> gr_colmgr <----+------ return FIFO <--+
                                                 |   ^       |                      |
                          o_col_sel/erase <------+   |       |                      |
                                                 v   |       |                      |
                                               gr_l1m ---- stream FIFO ---> gr_wilk --> gr_ped --> gr_evb
                                                             |            (ramp, i_cmp)  (tables)  (derandomizer)
   I2C <-----> gr_cfg --(shadows, snapshot)------------------+-- mailbox -----------------^           |
                                                             |                                      |
   o_up_data <-- gr_uplink <------------------------------- uplink FIFO <--------------------------+
   o_dout    <-- gr_dchain (train build)                     |
                                                   gr_xdom holds every crossing
                                                   gr_core holds every unit but the readout

Clock domains
-------------

The bunch clock ``i_clk_bx`` drives capture, matching, configuration and the
output. The core clock ``i_clk_core`` drives the ADC counter, the memories and
event building. The clocks are asynchronous, and ``gr_xdom`` holds every
crossing between them: the stream FIFO from ``gr_l1m`` to the core, the
return FIFO from the core to ``gr_colmgr``, the uplink FIFO from ``gr_evb``
to ``gr_uplink``, the mailbox for indirect register access, level
synchronizers, the count crossing, the reset synchronizer and the soft-reset
handshake. No other
register of one domain is read in the other.

Acquisition
-----------

``gr_trig`` catches every discriminator pulse in a catch cell and samples it
on the rising and then the falling bunch edge, so the hits of a bunch are
known at the second edge after it. ``gr_colmgr`` opens a column every bunch
and decides it at that edge: a column with a valid hit and no noise veto is
committed with its BCID, hit bits and gain bits; any other is erased and can
be reused at once. Two columns are therefore speculative at any time.

``gr_fcmd`` decodes the Hamming-protected fast commands and delays the whole
decoded stream by the same two bunches, so an accept, a BC0 or a resync is
handled in the same cycle as the hits of its own bunch.

Matching
--------

``gr_l1m`` keeps committed columns in a pending list in capture order and
matches accepts against its head with modulo-512 timestamp compares, which
makes BCID wraps and BC0 jumps irrelevant to matching. An expired column is
always at the head, so matching and release need no search. Each accept
becomes an entry of the 16-entry accept queue, and the queue is written out
in order as a tagged stream of EVENT, COLUMN and CONFIG entries. CONFIG
entries carry the core settings in force at each phase boundary, so every
event is converted with the settings of its own accept.

Conversion and event building
-----------------------------

``gr_wilk`` converts one column at a time with a Gray counter up to
``2^R - 1``, charge first and then time, and drains the codes scaled to
12-bit weight as soon as the time run ends. It starts a column only when
``gr_evb`` has room for it, so a ramp never stalls. ``gr_ped`` subtracts the
pedestal and drops channels at or below threshold per gain, and measures
pedestals on request. ``gr_evb`` writes each event into the derandomizer,
header last, and releases it to the reader only when complete. The reader
feeds ``gr_uplink``, which adds the CRC and sends one word per bunch clock.

The conversion faults are counted where they arise, in the same way in both
builds. ``gr_wilk`` pulses once for each column with a comparator timeout and
once for each column with a stuck comparator, after the column's time run,
and ``gr_ped`` pulses once for each column that used a stale pedestal entry.
The pulses cross to ``gr_cfg`` through the count crossing of ``gr_xdom`` and
increment ``CNT_CONV_TIMEOUT``, ``CNT_CONV_STUCK`` and ``CNT_PED_STALE``.
``gr_cfg`` also samples the free-column count of ``gr_colmgr``, the
accept-queue level of ``gr_l1m`` and the train phase of ``gr_fcmd`` every
bunch clock into the status registers ``FREE_COLUMNS``, ``AQ_LEVEL`` and
``TRAIN_PHASE``.

Trigger-primitive sums
----------------------

In the continuous build ``gr_tp`` measures the discriminator pulses in the
core domain, adds their energies into per-bunch cell sums and writes one
compressed entry per bunch into the result array of ``gr_xdom``. The sums of
a bunch are kept in a ring slot. ``gr_tp_final`` follows the core's bunch
count, moves the current slot on by one at every step (40 slots, counted from
0 after a reset), finalizes one slot per step, and keeps the error bit of
every slot and the count of lost closures. Forty slots cover the 35 bunches a
slot stays open, so the ring is smaller than the 64-entry result array. Each
channel (``gr_tp_chan``) has a TOT counter, the slot of its pulse's bunch and
a two-deep holding queue. Each cell (``gr_tp_cell``) has a registered
round-robin arbiter and a ring of 40 sums of 14 bits, each with a valid bit
so that a cleared slot reads as 0. ``gr_tp_cfg`` holds the settings of
indirect target 3.

The table gives the core clock edge at which each step takes effect. A value
at edge ``e`` is the one sampled by that edge, and a register loaded at ``e``
shows its new value after it. ``s(e)`` is the synchronized discriminator level
at ``e``, which is ``i_disc`` as sampled by the first synchronizer flop at
``e - 2``.

.. list-table:: Core-cycle pipeline of ``gr_tp``
   :header-rows: 1
   :widths: 14 86

   * - Edge
     - Step
   * - ``n``
     - Leading edge: the channel is armed and ``s(n)`` is 1. The TOT count
       becomes 1 and the pulse takes the current slot at ``n``, which holds
       the bunch that ``i_ts`` shows at ``n`` (the tag).
   * - ``n + 1`` on
     - The count goes up by one at every edge with ``s`` = 1.
   * - ``m``
     - Closure, when ``s(m)`` is 0 (TOT is the count) or when ``s(m)`` is 1
       with the count at 254 (TOT 255). A fall arms the channel at ``m``, so
       ``s(m + 1)`` = 1 is a new leading edge. After a saturated closure the
       channel arms at the first edge with ``s`` = 0. ``OFFSET``, ``TP_EN``
       and ``i_mask`` at ``m`` decide the energy and whether the closure is
       kept.
   * - ``m``
     - A kept closure is pushed if its queue held fewer than two entries
       after ``m - 1``. A pop at ``m`` makes no room for it. Otherwise it is
       lost, and the error bit of its slot is set at ``m``.
   * - ``m``, ``m + 1``
     - The losses at ``m`` are counted at ``m`` and added to the pending
       count at ``m + 1``. Every edge takes one from a pending count that is
       not 0. ``o_cnt_lost`` is high while the pending count is not 0, so a
       lone loss at ``m`` shows as ``o_cnt_lost`` sampled high at ``m + 2``.
   * - ``g`` (``m + 1`` at the earliest)
     - Grant: a cell's arbiter takes the channels whose queue is not empty
       after ``g - 1`` and whose ``TP_CELL`` at ``g`` is the cell. It grants
       the first of them at or after its pointer in channel order, with
       wrap-around, pops that queue at ``g`` and moves the pointer to the
       next channel.
   * - ``g + 1``
     - Read: the slot and energy of the popped entry are registered.
   * - ``g + 2``
     - Add: the slot's sum becomes ``min(sum + energy, 16383)``.
   * - ``T``
     - Step: ``i_ts`` at ``T`` differs from ``i_ts`` at ``T - 1``. The
       current slot moves on at ``T``, so a leading edge at ``T`` takes the
       new one. The slot opened 35 steps before and the tag
       ``(i_ts - 35) mod 512`` are registered.
   * - ``T + 1``
     - Read: the four sums and the error bit of that slot are registered,
       and the slot's sums and error bit are cleared.
   * - ``T + 2``
     - Each sum below its ``TP_THR`` is set to 0, the sums are compressed and
       ``o_res_valid``, ``o_res_slot`` (the tag mod 64) and ``o_res_data``
       are loaded.
   * - ``r``
     - A settings request (``i_mreq_valid``) is registered.
   * - ``r + 1``
     - A read or an error is answered (``o_mrsp_valid`` for one cycle).
   * - first ``T`` after ``r``
     - A write is loaded into the settings and answered. Closures, grants
       and the threshold use it from ``T + 1``.

An add into the slot being finalized must land by ``T - 1``. With the
longest TOT and 64 channels in one cell the last add of a bunch lands about
five edges before that, and an assertion checks at every add that the slot is
younger than 35 bunches.

At every edge with ``i_rst_n`` low the channels wait for a fall, the queues
empty, every sum becomes invalid, the error bits clear, the current slot goes
to 0, the pointers go to channel 0 and the pipelines empty. A settings
request in progress is dropped without an answer. The synchronizers reset to
1, so ``s`` is 1 at the first two edges after the reset, and a channel arms
at the first later edge with ``s`` = 0. Steps are counted from the second edge with ``i_rst_n`` high. The
first 35 steps finalize and clear their slots without loading
``o_res_valid``, and the 36th writes the tag that follows ``i_ts`` at the
first edge with ``i_rst_n`` high. Only ``i_hard_rst_n`` resets the settings
and the pending lost count, which drains during a soft reset.

Trigger-primitive link
----------------------

``gr_tplink`` sends one word per bunch on ``o_tp_data`` in the continuous
build. It keeps the 9-bit bunch count that tags the pulses, a 64-entry
history of ``BCID[2:0]``, and the state of the start and latency rules. The
bunch count steps at every rising bunch edge and only ``i_rst_n`` resets it.
The rest is reset by the bunch soft reset as well.

.. list-table:: Registers of ``gr_tplink``
   :header-rows: 1
   :widths: 20 80

   * - Register
     - Content during bunch ``t``
   * - ``count_r``
     - bunch count ``S(t)``, the tag of bunch ``t``
   * - ``gray_r``
     - ``S(t)`` in Gray code, the source of the core's copy
   * - ``bcid_r[64]``
     - ``BCID[2:0]`` of bunch ``b`` in entry ``S(b) mod 64``, for the 63
       bunches before ``t``
   * - ``run_r``
     - ``TP_CTRL.ENABLE`` in force
   * - ``fill_r``
     - bunches since the start ``t0``, up to 65
   * - ``last_r``
     - count of the last bunch described, ``S(t0) + 1`` until the first one
   * - ``word_r``
     - the word on ``o_tp_data``

The core's copy of the count passes through two core flops and is turned
back into binary without a register. The discriminators of ``gr_tp`` also
pass through two flops, so a leading edge and the count are sampled by the
same core edge, and the pulse is tagged with the count that this edge reads.
Because ``gray_r`` reaches the synchronizer up to one core period after the
bunch edge, an edge inside the tagging window (see Pulses and energies in
``doc/interface.rst``) can meet the count of either bunch at that edge.

The word for bunch ``t`` is worked out during bunch ``t - 1`` and loaded at
the edge that starts bunch ``t``. ``gr_cfg`` hands the link the ``TP_CTRL``
setting that will be in force in bunch ``t`` (the shadow, or the value the
shadow loads at that edge), so a boundary acts in the first bunch in which
the shadow holds it.

.. list-table:: Link pipeline for the word of bunch ``t``
   :header-rows: 1
   :widths: 30 70

   * - When
     - Step
   * - bunch ``t - 1``, first half
     - described bunch ``d = S(t) - L(t)``, read slot ``d mod 64``
   * - falling edge in bunch ``t - 1``
     - the array's read register takes entry ``d mod 64``
   * - bunch ``t - 1``, second half
     - tag compare, ``BCID[2:0]`` of ``d`` from the history, choice of the
       word
   * - rising edge that starts ``t``
     - word on ``o_tp_data``; ``CNT_TP_MISSING`` counts a missing entry at
       the same edge

``gr_fcmd`` holds the BCID of bunch ``t - 1`` during bunch ``t``, so the
history stores it under ``S(t) - 1``. That is the BCID a column of bunch
``t - 1`` carries, across BC0 and resync.

The link starts when ``ENABLE`` is in force and was not in the previous
bunch, which includes the first bunch after a reset with ``ENABLE`` set.
``fill_r`` then restarts from 0 and ``last_r`` becomes ``S(t0) + 1``. The
link sends the idle word while ``fill_r`` is below ``L + 2``, and from then
on describes bunch ``d``. A bunch ``d`` that is not later than ``last_r``
(modulo 512) gets an error word that is not counted and leaves ``last_r``
alone. Any later ``d`` gets a data word when the entry's tag is ``d``, and
an error word counted in ``CNT_TP_MISSING`` otherwise. Either way
``last_r`` becomes ``d``.

The masks reach ``gr_tp`` as ``CH_MASK | AUTOMASK``, registered once in the
bunch domain in ``gr_core`` and passed through one level synchronizer per
channel. ``gr_core`` sends indirect target 3 to ``gr_tp`` and every other
target to ``gr_ped``, and takes the answer of either. An answer of ``gr_tp``
while ``o_core_abort`` is high is dropped, because the mailbox's core side is
cleared then. In the train build ``gr_tp``, ``gr_tplink``, the ``TP_CTRL``
register and shadow, the two counters, the array and the new synchronizers
are not built, ``gr_core`` ties its ``o_tp_data`` to ``TP_IDLE_WORD``, and
every target goes to ``gr_ped``.

The unit testbench in ``dv/units/tplink`` (``make test-unit UNIT=tplink``)
runs ``gr_tplink`` and the result array against a model of the start,
latency and tag rules, with a core that skips some entries, latency
and enable changes at random bunches, and soft resets in traffic.

Train build
-----------

In the train build ``gr_fcmd`` runs the DAQ handshake of the SPIROC digital
part, columns are never released during the train, and after the train every
filled column is converted into a column-major map. ``gr_dchain`` reads the
map out bit-serially when the token arrives and passes the token on. The
units exchange the signals below, all in the bunch domain unless the table
says otherwise.

.. list-table:: Train signals between units
   :header-rows: 1
   :widths: 22 16 16 46

   * - Signal
     - From
     - To
     - Meaning
   * - ``running``
     - ``gr_fcmd``
     - ``gr_trig``, ``gr_colmgr``, ``gr_l1m``
     - acquiring: from ``FE_SETTLE`` bunches after the rise of
       ``i_start_acq`` to its fall
   * - ``wrap``
     - ``gr_fcmd``
     - ``gr_colmgr``
     - wrap count of the BCID, stored with each committed column
   * - ``boundary``
     - ``gr_fcmd``
     - ``gr_cfg``, ``gr_l1m``
     - rise of ``i_start_acq``: shadows load and a CONFIG entry is queued
   * - ``evnum``
     - ``gr_fcmd``
     - ``gr_l1m``, ``gr_dchain``
     - number of the latest train, taken at its accepted fall of
       ``i_start_conv_n``; the EVENT entry and no-map records carry it
   * - ``conv_start``
     - ``gr_fcmd``
     - ``gr_l1m``
     - one-bunch pulse ``ADC_SETTLE`` bunches after the fall of
       ``i_start_conv_n``, and at least two bunches after ``running``
       falls: stream the train event
   * - ``train_sat``
     - ``gr_fcmd``
     - ``gr_l1m``
     - the train is saturated; carried as ``data_lost`` in the EVENT entry
   * - ``hit_any``
     - ``gr_trig``
     - ``gr_fcmd``
     - a valid hit in this bunch: ``o_busy`` rises at the first of a train
   * - ``col_sat``
     - ``gr_colmgr``
     - ``gr_fcmd``
     - fewer than two free columns within ``DEPTH`` (the registered
       ``o_chip_sat`` of ``gr_colmgr``)
   * - ``event_end``
     - ``gr_colmgr``
     - ``gr_fcmd``
     - the core returned the end of the train event (``RET_EVENT_END``)
   * - ``sreset_done``
     - ``gr_xdom``
     - ``gr_fcmd``, ``gr_l1m``, ``gr_dchain``
     - a soft-reset handshake of either domain has completed; the map is
       lost, and no token is taken in that bunch clock
   * - ``token``
     - ``gr_dchain``
     - ``gr_fcmd``
     - one-bunch pulse, combinational: the chip takes the token (any phase),
       so both units see the same ``map_valid``
   * - ``map_valid``
     - ``gr_fcmd``
     - ``gr_dchain``
     - phase CONVERTED with a map that was not lost; sampled with the token
   * - ``map_lost``
     - ``gr_fcmd``
     - ``gr_dchain``
     - the train's map was lost to a soft reset (soft-reset bit of a no-map
       record)
   * - ``end_readout``
     - ``gr_dchain``
     - ``gr_fcmd``
     - one-bunch pulse, the same as ``o_end_readout``
   * - ``token_wrong``
     - ``gr_dchain``
     - ``gr_fcmd``
     - a token arrived while this chip held one; counted with the
       wrong-phase edges
   * - ``up_idle``
     - ``gr_dchain``
     - ``gr_xdom``
     - no token held: a bunch soft reset may start its handshake
   * - ``up_hold``
     - ``gr_xdom``
     - ``gr_dchain``
     - a bunch soft reset waits: close the record now
   * - ``xclr``
     - ``gr_xdom``
     - ``gr_dchain``
     - crossings cleared: the map words still to come are lost
   * - ``cnt_dropped``
     - ``gr_colmgr``
     - ``gr_cfg``
     - one pulse per bunch counted in ``CNT_DROPPED_HITS``
   * - ``cnt_lost_valid``
     - ``gr_dchain``
     - ``gr_cfg``
     - one pulse per no-map record sent with the soft-reset bit, counted in
       ``CNT_SRESET_LOST``
   * - ``phase``
     - ``gr_fcmd``
     - ``gr_cfg``
     - sequencer phase, read in ``TRAIN_PHASE``

``gr_fcmd`` drives ``o_chip_sat``, ``o_busy`` and the power enables in the
train build from these signals. ``gr_dchain`` samples ``i_start_readout``
and keeps a token that arrives during a soft-reset handshake on the bunch
hard reset, so that a soft reset never swallows the token. The map crosses to the bunch domain through
the uplink FIFO as soon as it is complete, in the order below, and
``gr_dchain`` reads it at the rate of the line. Each FIFO word carries one
line word in its low bits.

.. list-table:: Train map in the uplink FIFO
   :header-rows: 1
   :widths: 20 10 70

   * - Word
     - Flags
     - Data
   * - header
     - ``sof``
     - ``chain_header_t`` in bits 15:0, with chip ID 0 (``gr_dchain`` puts in
       the pins)
   * - end of event
     - ``eof`` when the train has no filled column
     - ``chain_eoe_t`` with truncated and no-map clear and the train's fault
       flags
   * - BCID words
     - ---
     - ``chain_bcid_t`` in bits 15:0, one per filled column
   * - column data
     - ``eof`` on the last
     - ``chain_data_t`` in bits 15:0: per column 36 time words, then 36
       charge words

``gr_dchain`` keeps the end-of-event word and sends it last, with the
truncated bit when the hold limit or a soft reset cuts the record. Words of a
cut record that are still to come are read and dropped up to ``eof``.
``gr_evb`` starts a new map only after the reader has passed the ``eof`` of
the previous one, and it reports room for every column in the train build
so that conversion never waits. A core soft reset or a soft-reset handshake
empties the map and the reader.

Memories
--------

Every RAM sits behind the one-port wrapper ``gr_ram_sp``, which maps arrays
over 4,096 bits to the ASAP7 fakeram macros for synthesis and has its own
behavioural model.

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Size
     - Macro
   * - Derandomizer
     - ``gr_evb``
     - 512 × 34
     - two fakeram7_256x34
   * - Train map
     - ``gr_evb``
     - 592 × 26 (576 channel slots and 16 BCID words)
     - three fakeram7_256x34
   * - Pedestal table
     - ``gr_ped``
     - 128 × 64
     - fakeram7_128x64
   * - Pedestal accumulators
     - ``gr_ped``
     - 128 × 64
     - fakeram7_128x64

The column hit and gain bits, the pending list, the accept queue, the sample
counts, the capture banks and the written-slot mask of the train map are
flops.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Basis
   * - Columns waiting for a decision
     - 13.2 on average
     - one bunch in ten for L + W + pipeline of about 132 bunches
   * - Accepts hitting a blind bunch
     - below 3·10^-4
     - pending count reaching about 28 of 32 columns
   * - Uplink load
     - 6.9 M of 40 M words/s at 100 kHz
     - 69 words for a single unsuppressed column
   * - Train readout, full map
     - 18,736 bits, 3.75 ms at 5 MHz
     - header 16, BCIDs 16 × 16, map 1,152 × 16, end of event 32
   * - Train conversion, 12 bits
     - at most 139,000 core cycles
     - 131,072 counts, 32 runs of at most 120 cycles of reset and settle, 16
       drains of 36 cycles, settling and handshakes

These are design estimates. Measured figures are in the README, each with the
make target that measured it.
