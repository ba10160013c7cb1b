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
to ``gr_uplink``, the column-message FIFO from ``gr_colmgr`` to ``gr_fine``
in the continuous build, the mailbox for indirect register access, level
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

Fine time stamps
----------------

In the continuous build ``gr_fine`` reads the interpolator of the analog
half, turns each hit register into a time, places it in the bunch that
``gr_trig`` gives the hit, and keeps the stamps of every column in a store
that the conversion drain reads. It runs in the core domain, whatever the
time source, so a change of ``TIME_SRC`` never finds a column without its
stamps. The train build has no ``gr_fine``, and ``gr_core`` ties its
interpolator outputs to 0 there.

.. code-block:: text

                      reads, markers             head hit, candidates
   pins <--> gr_fine_read ---------> gr_fine_hist ---------------> gr_fine_place
               |      ^                 |    ^                       |       |
      pending, |      | marker          |    | column                | stamp | markers
      selects  v      | requests        |    | messages              v writes|
             gr_fine_done <-------------+    +------------------ gr_fine_store <--> gr_wilk
               |   ^      reference pairings                         ^      (stamp reads,
               |   +-------------------------------------------------|------ done bits)
               |                 markers back from the write queue   |
               +----------------- bunch complete --------------------+

.. list-table:: Files of ``gr_fine`` (``rtl/core``)
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``gr_fine.sv``
     - unit top: the submodules, the fan-out of the column message to the
       history and the store, and the count pulses
   * - ``gr_fine_read.sv``
     - cycle counter and the Gray count outputs, ready and lock
       synchronizers, hold-off, register choice, select and clear, tap
       decode, count choice and extension, discarding after a reset or a
       relock, marker slots
   * - ``gr_fine_hist.sv``
     - hit queue, bunch history of 32 entries, pairing of the reference
       edges, candidate lookup for the head hit
   * - ``gr_fine_place.sv``
     - bunch choice with the two-sided guard, stamp arithmetic, write queue
   * - ``gr_fine_store.sv``
     - stamp RAM behind ``gr_ram_sp``, valid bits, owner of each column,
       port turns between the drain and the writes, per-column completion
   * - ``gr_fine_done.sv``
     - completion of each bunch from the pending registers and the markers

Cycle ``k`` below is the core clock period that starts at rising edge ``k``.
A registered output loaded at edge ``k`` is valid during cycle ``k``. A
valid/ready pair transfers in every cycle in which both are high. Every
submodule resets on ``i_rst_n``, which is the core-domain reset including the
core soft reset.

Unit ports
~~~~~~~~~~

.. list-table:: Ports of ``gr_fine``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_clk``
     - logic
     - in
     - core clock
   * - ``i_rst_n``
     - logic
     - in
     - core-domain reset, soft reset included
   * - ``i_fine_ready``
     - ``fine_regmask_t``
     - in
     - asynchronous ready lines, one per register, register 64 the
       reference
   * - ``i_fine_taps``
     - ``fine_taps_t``
     - in
     - taps of the register selected in the previous cycle
   * - ``i_fine_coarse_rise``
     - ``fine_count_t``
     - in
     - latched rise count of that register, Gray
   * - ``i_fine_coarse_fall``
     - ``fine_count_t``
     - in
     - latched fall count of that register, Gray
   * - ``i_fine_lock``
     - logic
     - in
     - asynchronous DLL lock
   * - ``o_fine_sel``
     - ``fine_sel_t``
     - out
     - register selected in this cycle, sampled at the next rising edge
   * - ``o_fine_clear``
     - logic
     - out
     - clear the register on ``o_fine_clear_sel`` during this cycle
   * - ``o_fine_clear_sel``
     - ``fine_sel_t``
     - out
     - the register selected in the previous cycle
   * - ``o_fine_count_rise``
     - ``fine_count_t``
     - out
     - Gray code of the cycle number, loaded at every rising edge
   * - ``o_fine_count_fall``
     - ``fine_count_t``
     - out
     - ``o_fine_count_rise`` loaded at every falling edge
   * - ``i_core_ts``
     - ``ts_t``
     - in
     - core copy of the bunch count (``o_core_ts`` of ``gr_xdom``)
   * - ``i_msg_valid``
     - logic
     - in
     - column message FIFO, read side
   * - ``o_msg_ready``
     - logic
     - out
     - 1 in every cycle out of reset; the message is taken in the cycle it
       is valid
   * - ``i_msg``
     - ``fine_msg_t``
     - in
     - bunch count, column and column-valid bit of one bunch
   * - ``i_rd_req_valid``
     - logic
     - in
     - stamp read request of the drain
   * - ``o_rd_req_ready``
     - logic
     - out
     - grant, in the cycle of the request (combinational from the request
       and registered state)
   * - ``i_rd_req``
     - ``fine_rd_req_t``
     - in
     - column and channel to read
   * - ``o_rd_rsp_valid``
     - logic
     - out
     - answer, in cycle ``g + 2`` for a grant in cycle ``g``
   * - ``o_rd_rsp``
     - ``fine_rd_rsp_t``
     - out
     - valid bit and stamp of the entry; the stamp reads ``FINE_NO_STAMP``
       while the valid bit is clear
   * - ``o_col_done``
     - ``colmask_t``
     - out
     - registered; bit ``c`` is 1 when the bunch that owns column ``c`` is
       complete or the column has no owner
   * - ``o_locked``
     - logic
     - out
     - registered; the synchronized lock is high and no discard pass is
       running
   * - ``o_cnt_bad_taps``
     - logic
     - out
     - one cycle per tap pattern discarded for no valid transition
   * - ``o_cnt_no_bunch``
     - logic
     - out
     - one cycle per hit that found no bunch
   * - ``o_cnt_lock_loss``
     - logic
     - out
     - one cycle per fall of the synchronized lock

Submodule ports
~~~~~~~~~~~~~~~

``gr_fine_read`` owns the interpolator pins of the table above (every pin
except ``i_core_ts``, the message, the stamp read, ``o_col_done`` and
``o_cnt_no_bunch``) and adds the ports below. A hit register selected in
cycle ``k`` is sampled at edge ``k + 1``, cleared during cycle ``k + 1``,
and appears on ``o_rd`` in cycle ``k + 3`` after the tap decode (edge
``k + 2``) and the count choice and extension (edge ``k + 3``). A marker
takes the slot of a select and appears three cycles later in the same way,
so reads and markers leave in the order of their slots.

.. list-table:: Ports of ``gr_fine_read`` besides the pins
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``o_now``
     - ``fine_cycle_t``
     - out
     - extended number ``N`` of this cycle; ``o_fine_count_rise`` is the
       Gray code of ``N[8:0]``
   * - ``i_hq_room``
     - logic
     - in
     - the hit queue can take the reads in flight; hit registers are
       selected and markers inserted only while it is high; the reference
       register is read regardless
   * - ``o_rd_valid``
     - logic
     - out
     - a decoded hit, reference or marker in this cycle; no ready
   * - ``o_rd``
     - ``fine_read_t``
     - out
     - kind, channel (hits), bunch count (markers) and time ``T``
       (``time_ext``, hits and references)
   * - ``o_pending``
     - logic [63:0]
     - out
     - registered; hit register ``r`` may hold an edge not yet read
       (synchronized ready high, or in hold-off)
   * - ``o_sel_valid``
     - logic
     - out
     - a hit register is selected in this cycle, discarded reads included
   * - ``o_sel``
     - ``ch_t``
     - out
     - that register
   * - ``i_marker_req``
     - logic
     - in
     - insert a marker; held until acknowledged
   * - ``i_marker_ts``
     - ``ts_t``
     - in
     - bunch count carried by the marker
   * - ``o_marker_ack``
     - logic
     - out
     - the marker takes this cycle's slot, which selects no register
   * - ``o_locked``
     - logic
     - out
     - as on ``gr_fine``
   * - ``o_cnt_bad_taps``
     - logic
     - out
     - as on ``gr_fine``
   * - ``o_cnt_lock_loss``
     - logic
     - out
     - as on ``gr_fine``

Discarded reads (during a discard pass or while the lock is low) do not
appear on ``o_rd`` and are not counted as bad patterns, but they appear on
``o_sel_valid``. The discard pass starts at the rise of the synchronized
lock and marks every register that is ready or in hold-off. For
``FINE_RELOCK_WAIT`` (3) more cycles it marks every register whose ready
line rises out of hold-off and discards every register it selects. A mark
is dropped when its register is read, or when it is neither ready nor in
hold-off. ``o_locked`` rises once the extension has ended and no mark is
left.

.. list-table:: Ports of ``gr_fine_hist``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_now``
     - ``fine_cycle_t``
     - in
     - cycle number from ``gr_fine_read``
   * - ``i_core_ts``
     - ``ts_t``
     - in
     - core copy of the bunch count
   * - ``i_rd_valid``, ``i_rd``
     - logic, ``fine_read_t``
     - in
     - decoded reads; hits and markers enter the hit queue, references are
       paired and written into the history
   * - ``o_hq_room``
     - logic
     - out
     - registered; at least ``FINE_HQ_SLACK`` (6) of the ``FINE_HQ_DEPTH``
       (16) entries are free
   * - ``i_msg_valid``, ``i_msg``
     - logic, ``fine_msg_t``
     - in
     - column message, written into entry ``ts mod 32`` at the edge that
       ends the cycle
   * - ``o_ref_valid``
     - logic
     - out
     - one cycle, the cycle after a reference read on ``i_rd``: it was
       paired with bunch ``o_ref_ts``
   * - ``o_ref_ts``
     - ``ts_t``
     - out
     - that bunch
   * - ``o_h_valid``
     - logic
     - out
     - registered; the head of the hit queue is a marker, or a hit that
       may be placed
   * - ``o_h``
     - ``fine_hit_t``
     - out
     - the head
   * - ``o_cand``
     - ``fine_cand_t``
     - out
     - history entries of the main bunch, the one before and the one after
       it, valid with ``o_h_valid`` for a hit
   * - ``i_h_ready``
     - logic
     - in
     - pop the head; the next head is presented in the following cycle, so
       one hit per cycle is sustained

The main bunch of a hit with time ``T`` is the latest history entry, by
bunch count within the 32 counts up to ``i_core_ts``, with a reference edge
``t_ref <= T``. Compares are made on ages against ``i_now``, so the 16-bit
times never wrap inside the 480-cycle read age. The entries before and after
the main bunch are presented with their valid bits clear when their ``ts``
is not the main bunch minus or plus one, and all three are clear when there
is no main bunch. ``o_h_valid`` rises for a hit when it may be placed under
the rule in the interface specification (section Bunches), with
``FINE_PLACE_WAIT`` counted against ``i_now``. The candidates can then no
longer change.

.. list-table:: Ports of ``gr_fine_place``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_h_valid``, ``i_h``, ``i_cand``
     - logic, ``fine_hit_t``, ``fine_cand_t``
     - in
     - head of the hit queue with its candidates
   * - ``o_h_ready``
     - logic
     - out
     - registered; at least two entries of the write queue are free
       besides the two held for a hit popped in the previous cycle
   * - ``o_wr_valid``
     - logic
     - out
     - registered; the head of the write queue is a stamp write, in cycle
       ``k + 2`` at the earliest for a hit popped in cycle ``k``
   * - ``o_wr``
     - ``fine_wr_t``
     - out
     - bunch count, column, channel and stamp of the write
   * - ``i_wr_ready``
     - logic
     - in
     - the store takes the write in this cycle
   * - ``o_marker_valid``
     - logic
     - out
     - one cycle: a marker left the head of the write queue, after every
       write queued before it
   * - ``o_marker_ts``
     - ``ts_t``
     - out
     - the marker's bunch count
   * - ``o_cnt_no_bunch``
     - logic
     - out
     - one cycle per hit popped with no candidate in range

``gr_fine_place`` applies the candidate steps of the interface
specification (section Bunches) to the three entries, with ``FINE_GUARD``,
``FINE_STAMP_MIN`` and ``FINE_STAMP_MAX`` as its limits. When both
neighbours are candidates in range with a column, which needs bunches
shorter than two guards, the later one is left out, so that a hit never
pushes more than two writes.

The write queue holds ``FINE_WQ_DEPTH`` (8) entries, stamp writes and
markers in order. A hit popped in cycle ``k`` pushes one write per bunch
that takes it (up to two) together in cycle ``k + 1``, after a register
stage between the bunch choice and the queue. A marker pushes itself in the
same way. A marker at the queue head leaves in one cycle without using the
store port.

.. list-table:: Ports of ``gr_fine_store``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_msg_valid``, ``i_msg``
     - logic, ``fine_msg_t``
     - in
     - a message with ``valid`` set clears the 64 valid bits of its column,
       makes ``ts`` its owner and clears its done bit, at the edge that
       ends the cycle
   * - ``i_wr_valid``, ``i_wr``
     - logic, ``fine_wr_t``
     - in
     - stamp write from the write queue
   * - ``o_wr_ready``
     - logic
     - out
     - the write has the port in this cycle (combinational from the two
       requests and the registered turn)
   * - ``i_rd_req_valid``, ``i_rd_req``, ``o_rd_req_ready``, ``o_rd_rsp_valid``, ``o_rd_rsp``
     - as on ``gr_fine``
     - ---
     - stamp read of the drain
   * - ``i_done_valid``
     - logic
     - in
     - one cycle: bunch ``i_done_ts`` is complete
   * - ``i_done_ts``
     - ``ts_t``
     - in
     - that bunch
   * - ``o_col_done``
     - ``colmask_t``
     - out
     - as on ``gr_fine``

A write whose ``ts`` is not the owner of its column, or whose channel's
valid bit is already set, is dropped and still uses its turn. A message and a write in the same cycle apply the message
first. When the read and the write both request, the one that lost the
last contested cycle wins (the drain wins the first after reset), so each
gets every second cycle. The RAM is
``gr_ram_sp`` with 2,048 words of 12 bits at address ``{col, ch}``, which
the wrapper maps to one fakeram7_2048x39. The valid bits, owners and done
bits are flops. After reset every column has no owner and its done bit set.
The store asserts that every message is for a bunch later than the last
one completed.

.. list-table:: Ports of ``gr_fine_done``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_core_ts``
     - ``ts_t``
     - in
     - core copy of the bunch count
   * - ``i_ref_valid``, ``i_ref_ts``
     - logic, ``ts_t``
     - in
     - reference pairings from ``gr_fine_hist``
   * - ``i_pending``
     - logic [63:0]
     - in
     - from ``gr_fine_read``
   * - ``i_sel_valid``, ``i_sel``
     - logic, ``ch_t``
     - in
     - hit register selected in this cycle
   * - ``o_marker_req``
     - logic
     - out
     - registered; request a marker for bunch ``o_marker_ts``
   * - ``o_marker_ts``
     - ``ts_t``
     - out
     - the bunch
   * - ``i_marker_ack``
     - logic
     - in
     - the marker was inserted
   * - ``i_marker_valid``, ``i_marker_ts``
     - logic, ``ts_t``
     - in
     - a marker left the write queue
   * - ``o_done_valid``
     - logic
     - out
     - one cycle, the cycle after ``i_marker_valid``
   * - ``o_done_ts``
     - ``ts_t``
     - out
     - ``i_marker_ts`` of that marker

``gr_fine_done`` completes the bunches one after another, every bunch count
in turn, from ``i_core_ts - 1`` as it stands in the first cycle out of reset.
The point of bunch ``n`` is the first cycle in which a reference has been
paired with bunch ``n + 2`` or later, or ``(i_core_ts - n) mod 512`` lies in
``FINE_DONE_AGE`` (4) to 255, and the marker of bunch ``n - 1`` has been
requested. From the point on it keeps a snapshot of ``i_pending``, clears a
bit when its register is selected or when its ``i_pending`` bit is 0, and
requests the marker of bunch ``n`` when the snapshot is empty. Markers are
requested in bunch order and come back in that order, so several can be in
flight.

It also requests the marker once ``(i_core_ts - n) mod 512`` has reached
``FINE_DONE_LAG`` (48), whatever the snapshot holds. This keeps completion
less than half the count behind under a load beyond the store port, where
the window of done bunches would otherwise wrap. The limit lies above the
32 bunches of the history, so every hit of bunch ``n`` placed after its
marker finds no entry for it and is counted as no bunch, and above the lag
of the worst burst within the load limit (about 36 bunches).

Changed units
~~~~~~~~~~~~~

.. list-table:: New ports of ``gr_colmgr`` (continuous build; tied off in the train build)
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``o_fmsg_valid``
     - logic
     - out
     - combinational; high in every bunch clock out of reset while
       ``i_quiesce`` is low
   * - ``o_fmsg``
     - ``fine_msg_t``
     - out
     - combinational; the message of the bunch that starts at the next edge:
       ``ts = i_ts + 1``, ``col`` and ``valid`` the column and enable that
       the edge loads into ``o_col_sel`` and ``o_col_sel_en``
   * - ``i_fmsg_ready``
     - logic
     - in
     - the FIFO has room; it is always high when ``o_fmsg_valid`` is, and
       an assertion checks it

The FIFO writes the message at the bunch edge that opens the column, so the
message of bunch ``t`` carries ``S(t)``, the bunch count that ``gr_tplink``
holds and the core copies during bunch ``t``. ``gr_fcmd``'s TS and that
count step at the same edges and are reset together by ``i_rst_n``, so
``i_ts + 1`` is ``S(t)``; ``gr_core`` asserts that they are equal.

.. list-table:: New ports of ``gr_xdom``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_fmsg_w_valid``, ``o_fmsg_w_ready``, ``i_fmsg_w_data``
     - logic, logic, ``FINE_MSG_W`` bits
     - ---
     - write side in the bunch domain
   * - ``o_fmsg_r_valid``, ``i_fmsg_r_ready``, ``o_fmsg_r_data``
     - logic, logic, ``FINE_MSG_W`` bits
     - ---
     - read side in the core domain, the registered output of the
       asynchronous FIFO

The FIFO is built with parameter ``FINE_MSG`` set in the continuous build,
is ``2^FINE_MSG_DEPTH_LOG2`` (4) entries deep, and is cleared with the other
FIFOs inside the soft-reset handshake. ``LEVELS_C2B`` grows by one for the
lock level and ``COUNTS_C2B`` by ``FCNT_COUNT`` for the fine counts in the
continuous build.

.. list-table:: New ports of ``gr_wilk`` (inputs tied off in the train build)
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_fine_done``
     - ``colmask_t``
     - in
     - ``o_col_done`` of ``gr_fine``; in interpolator mode the drain of
       column ``c`` starts only in a cycle in which bit ``c`` is 1
   * - ``o_stamp_req_valid``
     - logic
     - out
     - stamp read request, one per enabled channel of the drain
   * - ``o_stamp_req``
     - ``fine_rd_req_t``
     - out
     - column and channel
   * - ``i_stamp_req_ready``
     - logic
     - in
     - grant in the same cycle; a request not granted is held
   * - ``i_stamp_rsp_valid``
     - logic
     - in
     - answer in cycle ``g + 2``
   * - ``i_stamp_rsp``
     - ``fine_rd_rsp_t``
     - in
     - valid bit and stamp
   * - ``o_cnt_no_stamp``
     - logic
     - out
     - one cycle per drained channel with its hit bit set and its valid bit
       clear, in interpolator mode

``gr_wilk`` takes ``time_src`` from the CONFIG entry in force for the
column. In interpolator mode it runs the charge run only, waits for
``i_fine_done``, and drains each enabled channel with the time code
``stamp`` when the hit bit and the valid bit are set and ``FINE_NO_STAMP``
otherwise. The channel's flags come from the charge run. It sets
``COL_END_NO_STAMP`` in the column's end entry when a channel was counted on
``o_cnt_no_stamp``, and ``gr_ped`` passes that bit on unchanged.

The stamp reads sit in ``gr_wilk_stamps`` (``rtl/core/gr_wilk_stamps.sv``),
which ``gr_wilk_run`` places in the continuous build only. They start as soon
as ``i_fine_done`` shows the column's bunch complete, which may be during
the charge run. They follow the drain's channel order and run at most four
channels ahead of it. An answer cannot be held back, so a read is requested
only while the four-entry answer queue has room for it and for the answers
still on their way. A drain that finds the queue empty stalls as it does
for a lost port turn.

``gr_evb`` has no new port. It writes ``time_src`` of the event's CONFIG
entry into header 0 bit 27 (``header0_t.time_src``) and the OR of the
``COL_END_NO_STAMP`` bits of the event's columns into header 1 bit 19
(``flags_t.no_stamp``).

.. list-table:: New ports of ``gr_cfg``
   :header-rows: 1
   :widths: 22 16 6 56

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_status_fine_lock``
     - logic
     - in
     - ``o_locked`` of ``gr_fine`` through the level crossing, read as
       ``STATUS.FINE_LOCK``; tied to 0 in the train build
   * - ``i_cnt_fine``
     - ``fault_count_t [FCNT_COUNT-1:0]``
     - in
     - steps of the count crossing, indexed by ``FCNT_BAD_TAPS``,
       ``FCNT_NO_STAMP``, ``FCNT_NO_BUNCH`` and ``FCNT_LOCK_LOSS``, added to
       the four ``CNT_FINE_*`` counters

``FINE_CTRL.TIME_SRC`` is a *config* register that ``gr_cfg`` snapshots
into ``core_cfg_t.time_src``. In the train build it reads 0 and the
snapshot carries 0.

``gr_core`` gets the interpolator ports of ``gr_cont_top`` with the same
names and widths, in both builds. It instantiates ``gr_fine`` in the
continuous build, with ``i_rst_n`` the core soft reset and ``i_core_ts`` the
core copy that ``gr_tp`` uses, and ties the outputs to 0 in the train
build, where ``gr_train_top`` ties the inputs to 0. The train build
therefore synthesizes to the same logic as before.

The unit testbench in ``dv/units/fine`` (``make test-unit UNIT=fine``) runs
``gr_fine`` against an interpolator model and a model of the placement,
completion and store rules, with bursts, edges close to the reference
edges, bubbles, lock loss and resets in traffic.

Automatic gain selection
------------------------

The analog memory keeps a high-gain and a low-gain sample in every cell. In
the dual modes of ``GAIN_CTRL`` the charge run converts both against one
ramp, and the drain picks the gain of each channel. The mode and the switch
level travel in the CONFIG entry (``core_cfg_t.gain_mode`` and
``gain_switch``), so no unit reads ``GAIN_CTRL`` itself, and EXTERNAL, the
reset value, leaves every path as it was.

.. code-block:: text

   i_cmp     --> sync --> high-gain bank --+
   i_cmp_low --> sync --> low-gain bank  --+--> drain: pick, scale --> gr_ped --> gr_evb
                 (ignored while o_rd_dual is 0)      |                 (picked   (gain bit and
   o_rd_dual <-- run sequencer                       +--> CNT_GAIN_LOW  gain)    mode field)

Conversion
~~~~~~~~~~

``gr_wilk`` is split by function. ``gr_wilk`` keeps the stream handshakes,
the settings of the CONFIG entry and the column, the ramp range and the
output register. ``gr_wilk_run`` holds the run sequencer, the counter, the
other pins and the drain order, and it instantiates ``gr_wilk_stamps`` for
the stamp reads of the interpolator mode. ``gr_wilk_bank`` holds one capture
bank with its synchronizers and its fired, timeout and stuck flags. It is
instantiated twice, once per gain, so both banks see the same counter copy
and the same arming window. ``gr_wilk_drain`` holds the charge hold bank,
the pick, the column's fault flags and counts, and the formatting of the
drained channel.

The low-gain bank is armed by ``o_rd_dual`` itself, so ``i_cmp_low`` is
never captured while ``o_rd_dual`` is 0, whatever its synchronizers hold.
The bank is cleared at the start of every charge run. The run ends when
every enabled channel has fired in each armed bank, or at full count, as for
one bank. The time run reuses the high-gain bank, whose charge results are
copied to the hold bank as before. The low-gain bank is not armed or cleared
in the time run and keeps its codes until the drain, so it needs no hold
copy. In a dual interpolator column the drain reads both capture banks
directly.

The AUTO rule is settled during the charge run, so that no unit compares
codes with ``SWITCH``. When the column is taken, ``gr_wilk`` turns
``gain_switch`` into the ramp tick at which the delayed counter copy first
holds a code whose scaled value reaches it, or the tick of the stuck check
when ``gain_switch`` is 0. At that tick the drain copies the high-gain fired
flags into an under-switch mask. A channel outside the mask then either
fires with a code at or above ``SWITCH`` or times out, and both cases pick
the low gain. The pick of every channel is therefore known when the last
run ends, and the column's ``conv_timeout`` for ``o_cnt_timeout`` and the
column end entry needs no comparator per channel. In the drain both Gray
codes of the drained channel are converted in parallel, and the channel's
pick bit selects the code, the gain bit and the timeout flag. This adds one
multiplexer to the cycle of the output register and no stage.

.. list-table:: Drained channel entry (``core_channel_t``)
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - ``gain``
     - EXTERNAL: the COLUMN entry's gain bit; AUTO: the rule; HIGH: 1; LOW: 0
   * - ``charge``
     - the picked gain's code, scaled to 12-bit weight
   * - ``other_code``
     - the other gain's code, scaled, in the dual modes; 0 in EXTERNAL
   * - ``timeout``
     - the picked gain's charge timeout, or the time run's
   * - ``stuck``
     - either charge comparator's stuck flag in the dual modes, or the time
       run's
   * - ``ch``, ``hit``, ``time_code``, ``ped_stale``
     - as before

``gr_wilk`` has a new output ``o_cnt_gain_low``, one cycle for each drained
channel that AUTO picked low, registered with the drained entry. The column
fault pulses ``o_cnt_timeout`` and ``o_cnt_stuck`` take the new flags, and
so does the column end entry.

Pedestals, events and counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gr_ped`` keeps the mode of the last CONFIG entry it passed. The table
index, the enables and the ``ped_stale`` check use the entry's ``gain``. A
statistics sample is the entry's ``charge`` when the run's gain equals
``gain``, and in a dual mode its ``other_code`` otherwise, where EXTERNAL
drops that channel. A CONFIG entry whose ``gain_mode`` differs from the kept
one aborts a busy run in the cycle that aborts it for a resolution change,
and sets status bit 9.

``gr_evb`` writes the entry's gain bit into the channel word and the train
map as before, and never reads the COLUMN entry's gain bits. It keeps the
mode of the current CONFIG entry for the column words and the mode of the
train event for the map reader, which writes it into bits 15:14 of every
time and charge word.

``gr_cfg`` holds ``GAIN_CTRL`` in the triplicated register file and its
snapshot in the triplicated core shadow, so the CONFIG entry of every phase
boundary and the repeated one after a soft reset carry it. The count
crossing of ``gr_xdom`` gets one more count, ``CNT_GAIN_LOW``, in both
builds. ``gr_l1m`` passes the wider ``core_cfg_t`` unchanged.

.. list-table:: Added storage
   :header-rows: 1

   * - Item
     - Continuous
     - Train
   * - Low-gain code, two synchronizer flops, fired, timeout and stuck flags
     - 64 × 17 flops
     - 36 × 17 flops
   * - Under-switch mask, mode and switch tick of the CONFIG entry and the
       column, ``o_rd_dual`` and ``o_cnt_gain_low``
     - 64 + 31 flops
     - 36 + 31 flops
   * - Second code on the drain path to ``gr_ped``, mode in ``gr_ped`` and
       ``gr_evb``, ``GAIN_CTRL`` and its shadow (three copies each)
     - about 100 flops
     - about 100 flops
   * - Mode and level in each of the 16 accept-queue slots of ``gr_l1m``
     - 224 flops
     - 224 flops
   * - Count crossing of ``CNT_GAIN_LOW``, and 7-bit totals for every count
       of the train build (up to 77 pulses per bunch period)
     - about 12 flops
     - about 70 flops

``make synth`` gives 37,709 registers and 165,677 cells for ``gr_cont_top``
against 36,066 and 159,140 before the feature, and 14,972 registers and
58,050 cells for ``gr_train_top`` against 14,095 and 53,700.

Readback signatures
-------------------

The readback signatures add one core unit, ``gr_tabcrc``, a read-only scan
port to ``gr_ped`` and to ``gr_tp``, and one crossing to ``gr_xdom``. The
upset counters, the register signature, the shadow check and both compares
are in ``gr_cfg``. The behaviour and the registers are specified in
``doc/interface.rst`` (Readback signatures and upset counters).

.. code-block:: text

                         bunch domain              |              core domain
                                                   |
   gr_cfg: register walker, compares, counters     |
      ^  i_tab_msg_valid, i_tab_msg                |
      |                                            |
      +---- gr_xdom: message crossing <------------+---- gr_tabcrc <--- scan --- gr_ped (pedestal table)
      |                                            |        ^       <-- scan --- gr_tp (settings, continuous)
      +---> gr_xdom: epoch synchronizer -----------+--------+
         o_tab_epoch                               |   i_epoch

Table walker
~~~~~~~~~~~~

``gr_tabcrc`` reads the table image of the build in its byte order and
folds one byte per core cycle into a CRC-32 state with ``sig_byte()``. It
fetches the pedestal entries in index order through the scan port of
``gr_ped`` and keeps one entry ahead in a second 64-bit register, so the
fetch of the next entry has four cycles of slack against the port before a
byte is missed. The settings words of ``gr_tp`` follow without a gap. The
scan port of ``gr_tp`` answers the index of the previous cycle, so the walker
moves the index on after each low byte, and the high byte still sees its
word. With the table port idle the first byte is folded four cycles after
the pass starts, and a pass takes 1,164 core cycles in the continuous build
and 580 in the train build, against the specification's 1,200 and 620.

A finished pass waits as a result, with the epoch it started with, until the
message register is free. A pending write report is loaded there first. The
message register offers its message to ``gr_xdom`` and keeps it until the
crossing takes it. The walker starts the next pass in the cycle after the
crossing takes its result.

A covered write, a change of ``i_epoch`` and ``i_rst_n`` restart a pass in
progress. A finished result describes a complete image, so a covered write
leaves it waiting or offered, and its report follows it. A change of
``i_epoch`` drops a result that waits and starts a new pass, and a result
already offered then stays offered with its old epoch. ``i_rst_n`` drops the
result in both cases and withdraws the offer. An entry request in flight at
a restart is kept until ``gr_ped`` answers it, because the scan port holds a
request with its index until it is served, and its entry is then dropped.
The pending write report and an offered report take ``i_hard_rst_n`` only,
so a core soft reset neither drops nor repeats a report.

.. list-table:: Ports of ``gr_tabcrc``
   :header-rows: 1
   :widths: 24 22 6 48

   * - Port
     - Type
     - Dir
     - Meaning and timing
   * - ``i_clk``
     - logic
     - in
     - core clock
   * - ``i_rst_n``
     - logic
     - in
     - core-domain reset, soft reset included; abandons the pass
   * - ``i_hard_rst_n``
     - logic
     - in
     - core-domain reset of ``i_rst_n`` only; pending report and message
   * - ``o_ped_scan_req``
     - logic
     - out
     - entry request, held with its index until ``i_ped_scan_valid``
   * - ``o_ped_scan_index``
     - ``[PED_INDEX_W-1:0]``
     - out
     - entry index, 0 to ``2 * CHANNELS - 1``
   * - ``i_ped_scan_valid``
     - logic
     - in
     - one cycle per served request, with the entry
   * - ``i_ped_scan_data``
     - ``[PED_ENTRY_W-1:0]``
     - in
     - the 64-bit entry
   * - ``o_tp_scan_index``
     - ``[TP_SCAN_INDEX_W-1:0]``
     - out
     - settings word index, 0 to 63 channels, 64 to 67 cell thresholds
   * - ``i_tp_scan_data``
     - ``[TP_SCAN_W-1:0]``
     - in
     - the word of the index of the previous cycle; 0 in the train build
   * - ``i_ped_write``, ``i_tp_write``
     - logic
     - in
     - one cycle per covered write, in the cycle the new value can be read
   * - ``o_msg_valid``, ``i_msg_ready``, ``o_msg``
     - logic, logic, ``tab_msg_t``
     - out, in, out
     - message to ``gr_xdom``, taken in a cycle with both high, stable
       until then; a result is withdrawn while ``i_rst_n`` is low
   * - ``i_epoch``
     - logic
     - in
     - synchronized restart epoch of ``gr_cfg``

Scan ports
~~~~~~~~~~

The scan port of ``gr_ped`` uses the table RAM only in a cycle when no other
user wants it: the default fill, a statistics finalization for its whole
run, an indirect access from its start to its answer, and a stream read of
a channel. It reads in such a cycle and answers in the next one from the RAM
output register, which every other user reads one cycle after its own read,
so no user ever waits for the scan. A request is not served in the cycle its
previous answer is out, because the walker drops it only after the answer.
Nothing is served while ``i_rst_n`` is low. ``o_table_write`` is registered
from the RAM's write enable, so it follows every entry written by the fill,
a finalization or the indirect window, in the cycle the new entry can be
read.

The scan port of ``gr_tp`` is a register loaded every cycle from a
multiplexer over the 68 settings words, each formatted as target 3 reads it.
The indirect read of target 3 uses the same words. ``o_table_write`` is the
registered apply strobe of a target-3 write, so it is high in the cycle in
which the flops hold the new value. A write is reported whatever value it
writes. In the train build ``gr_core`` ties the walker's scan data and its
``i_tp_write`` to 0.

.. list-table:: New ports of ``gr_ped`` and ``gr_tp``
   :header-rows: 1
   :widths: 14 24 6 56

   * - Unit
     - Port
     - Dir
     - Meaning
   * - ``gr_ped``
     - ``i_scan_req``, ``i_scan_index``
     - in
     - entry request and index, held until served
   * -
     - ``o_scan_valid``, ``o_scan_data``
     - out
     - one cycle per served request, with the entry
   * -
     - ``o_table_write``
     - out
     - one cycle per entry written
   * - ``gr_tp``
     - ``i_scan_index``
     - in
     - settings word index
   * -
     - ``o_scan_data``
     - out
     - registered word of the index of the previous cycle
   * -
     - ``o_table_write``
     - out
     - one cycle per target-3 write, when it takes effect

The message crossing and the epoch synchronizer are described in
``doc/crossings.rst`` (Table signature).

Storage
~~~~~~~

.. list-table:: Flops of the readback signatures in the core and the crossing
   :header-rows: 1

   * - Item
     - Continuous
     - Train
   * - ``gr_tabcrc``: CRC state and result, current and next entry, message
       register
     - 226 flops
     - 226 flops
   * - ``gr_tabcrc``: pass position, entry and word indices, request and
       control bits
     - 45 flops
     - 36 flops
   * - Scan answer and write strobes of ``gr_ped`` and ``gr_tp`` (bits 15:14
       of the scan answer are always 0 and are removed)
     - 17 flops
     - 2 flops
   * - Message crossing and epoch synchronizer of ``gr_xdom``
     - 77 flops
     - 77 flops

``make synth`` gives 38,563 registers and 174,737 cells for ``gr_cont_top``
against 37,709 and 165,677 before the feature, and 15,800 registers and
64,730 cells for ``gr_train_top`` against 14,972 and 58,050. The feature
adds 854 flops to the continuous build and 828 to the train build. The
table above holds 365 and 341 of them, and the rest are in ``gr_cfg``.
``make tmr-check`` counts 706 and 683 triplicated bits against 640 and 617.
The 66 added bits are ``CRC_CTRL`` (2 bits) and the two 32-bit references
``REG_CRC_REF`` and ``TAB_CRC_REF``.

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
   * - ``chain_dropping``
     - ``gr_dchain``
     - ``gr_fcmd``, ``gr_evb`` (core domain)
     - the rest of a cut map is being dropped from the uplink FIFO; an
       ``event_end`` that comes meanwhile is kept, and CONVERSION ends
       once this falls. It crosses to the core as bit 0 of the bunch-to-core
       level bank, where its rise ends the map that ``gr_evb`` copies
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
   * - end of a cut map
     - ``eof``
     - zero; takes the place of the words not yet issued when
       ``chain_dropping`` rises

``gr_dchain`` keeps the end-of-event word and sends it last, with the
truncated bit when the hold limit or a soft reset cuts the record. Words of a
cut record that are still to come are read and dropped up to ``eof``.
``gr_evb`` starts a new map only after the reader has passed the ``eof`` of
the previous one. The reader therefore watches ``chain_dropping`` in the core
domain. At its rise, while the reader still issues words of a map, it issues
no further RAM read and puts one word with ``eof``, no ``sof`` and zero data
behind the words already issued. At most 16 words in the FIFO, four in the
reader's buffer and that word are then left to drop, and the reader lets go
of the map once the word has entered the FIFO. ``gr_evb`` thus reports room
for every column in the train build, and conversion never waits for the map.
A rise while the reader is idle or has already issued the map's own ``eof``
changes nothing. The rise always finds the cut map, because it crosses in
three core cycles and the next train starts only after ``o_end_readout``,
one bunch clock after the drop has started. ``gr_fcmd`` still ends CONVERSION only once ``gr_dchain``
has dropped the last word, so a map token always finds the new map's header
first. A core soft reset or a soft-reset handshake empties the map and the
reader.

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
   * - Fine time stamps (continuous build)
     - ``gr_fine``
     - 2,048 × 12
     - fakeram7_2048x39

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
   * - Fine time stamps, burst of every channel in one bunch
     - read within about 75 core cycles
     - 64 hit reads, about seven reference reads, synchronizers
   * - Fine time stamps, edge to write
     - below about 320 core cycles
     - 128 guard writes sharing the port with back-to-back drains
   * - Fine time stamps, bunch history
     - 32 bunches (307 core cycles)
     - the oldest hit that can still be held

These are design estimates. Measured figures are in the README, each with the
make target that measured it.
