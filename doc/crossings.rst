Clock-domain crossings
======================

The bunch clock ``i_clk_bx`` and the core clock ``i_clk_core`` are
asynchronous. Every signal that passes between them goes through
``gr_xdom``, which holds the reset synchronizer, three asynchronous FIFOs, a
mailbox, two banks of level synchronizers, the count crossing and the
soft-reset handshake, the table-signature message crossing and its epoch
synchronizer, and in the continuous build the bunch count, the
trigger-primitive result array and the column-message FIFO. No
other register of one domain is read in the other. The synchronizer flops,
the pulse catch cells, the RAMs and the triplicated registers sit behind the
wrappers in ``rtl/cells``, so that a chip flow can map each one to a library
cell or a macro.

.. list-table:: Crossings of one top
   :header-rows: 1

   * - Crossing
     - Direction
     - Width
     - Depth
     - Writer
     - Reader
   * - stream FIFO (``b2c``)
     - bunch to core
     - ``STREAM_W``
     - 8
     - ``gr_l1m``
     - core units
   * - return FIFO (``ret``)
     - core to bunch
     - ``RET_W``
     - 8
     - core units
     - ``gr_colmgr``
   * - uplink FIFO (``upf``)
     - core to bunch
     - ``UPW_W`` (34)
     - 16
     - ``gr_evb`` reader
     - ``gr_uplink``
   * - mailbox (``mb``)
     - bunch to core and back
     - ``REQ_W``, ``RSP_W``
     - 1
     - ``gr_cfg``
     - ``gr_ped``
   * - level banks
     - each way
     - ``LEVELS_C2B``, ``LEVELS_B2C``
     - ---
     - any unit
     - any unit
   * - counts
     - core to bunch
     - ``COUNTS_C2B`` of ``COUNT_W`` (4 continuous, 7 train)
     - ---
     - ``gr_wilk``, ``gr_ped``, ``gr_tp``
     - ``gr_cfg``
   * - bunch count (``ts``)
     - bunch to core
     - ``TS_W`` (9), Gray code
     - ---
     - ``gr_tplink``
     - ``gr_tp``
   * - result array (``tp``)
     - core to bunch
     - ``TP_ENTRY_W`` (38)
     - 64
     - ``gr_tp``
     - ``gr_tplink``
   * - column messages (``fmsg``)
     - bunch to core
     - ``FINE_MSG_W`` (15)
     - 4
     - ``gr_colmgr``
     - ``gr_fine``
   * - table messages (``tab``)
     - core to bunch
     - ``TAB_MSG_W`` (34)
     - 1
     - ``gr_tabcrc``
     - ``gr_cfg``
   * - table epoch
     - bunch to core
     - 1
     - ---
     - ``gr_cfg``
     - ``gr_tabcrc``

Resets
------

``i_rst_n`` goes through ``gr_cell_rst_sync``, the two-domain reset
synchronizer of the SPIROC digital part (Section III). Two flops on the bunch
clock give ``o_bx_rst_n`` and two flops on the core clock behind them give
``o_core_rst_n``. Both outputs fall as soon as ``i_rst_n`` falls. After
``i_rst_n`` rises, ``o_bx_rst_n`` rises at the second rising bunch edge and
``o_core_rst_n`` at the second rising core edge after that. These are the
only flops with an asynchronous reset. Every other register, in the crossings
and in the units, is reset synchronously by one of the two outputs.

The soft-reset handshake adds ``o_bx_srst_n`` and ``o_core_srst_n``. Each is
low while its hard reset is low and while a soft reset of its domain holds
the units. Connect ``o_bx_srst_n`` to ``gr_trig``, ``gr_colmgr``, ``gr_l1m``
and ``gr_uplink``, and ``o_core_srst_n`` to ``gr_wilk``, the datapath of
``gr_ped`` and ``gr_evb``. ``gr_cfg`` and the pedestal tables take the hard
resets only.

Asynchronous FIFOs
------------------

``gr_afifo`` is a first-word-fall-through FIFO with Gray-coded pointers. The
storage is written in the write domain. In the read domain a multiplexer
selects the next entry into a head register, which drives ``o_r_data``, so
every path that crosses ends in that register and the reader's logic behind
it is an ordinary path of the read clock. Each pointer reaches the other
domain through two synchronizer flops, and the head register takes one more
read cycle. An entry therefore reaches ``o_r_valid`` three to four read
cycles after it is written, and its space is returned to the writer two to
three write cycles after it is read. The head register keeps its slot in the
storage until the entry is read, so the depth is unchanged. A transfer takes
place at a rising edge where valid and ready are both high. The head
register is refilled on that edge, so a reader can take one entry per cycle.
``o_r_data`` holds the oldest entry while ``o_r_valid`` is high and does not
change until that entry is read.

Each side has a synchronous clear and a stop input besides its reset. While a
side is in reset or clear, its pointers and its copy of the other side's
pointer are held at zero and it offers no transfer (``o_w_ready`` or
``o_r_valid`` is low). While a side is stopped it keeps its pointers and
offers no transfer. Pointers only move forward, except through a reset or a
clear, and the handshake below clears both sides of every FIFO together.

The levels are registered and lag the pointers by one cycle. The write level
counts the entries that the writer knows of, and is frozen while the write
side is stopped. The read level counts the entries that the reader can see,
the one in the head register included, and reads 0 while the read side is
stopped. When an entry reaches an empty FIFO, ``o_r_valid`` and the read
level rise on the same edge. Both levels are 0 in reset and clear.

.. list-table:: gr_afifo ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_wclk``, ``i_wrst_n``
     - in
     - 1
     - write clock and synchronous reset
   * - ``i_wclr``
     - in
     - 1
     - write-side clear, held during the soft-reset handshake
   * - ``i_wstop``
     - in
     - 1
     - write side offers no transfer and keeps its pointers
   * - ``i_w_valid``, ``o_w_ready``, ``i_w_data``
     - in, out, in
     - 1, 1, ``WIDTH``
     - write port
   * - ``o_w_level``
     - out
     - ``DEPTH_LOG2`` + 1
     - entries seen by the writer
   * - ``i_rclk``, ``i_rrst_n``
     - in
     - 1
     - read clock and synchronous reset
   * - ``i_rclr``, ``i_rstop``
     - in
     - 1
     - read-side clear and stop
   * - ``o_r_valid``, ``i_r_ready``, ``o_r_data``
     - out, in, out
     - 1, 1, ``WIDTH``
     - read port, first word falls through from the head register
   * - ``o_r_level``
     - out
     - ``DEPTH_LOG2`` + 1
     - entries seen by the reader

Mailbox
-------

``gr_mailbox`` carries one request at a time from the bunch domain to the
core and its answer back, with a four-phase handshake. When you offer a
request on ``i_mb_req_valid`` and ``o_mb_req_ready`` is high, the mailbox
stores the data and raises its request level. The core side sees the level
through a synchronizer, only then copies the data, and gives one pulse on
``o_mb_creq_valid`` with ``o_mb_creq_data``. The responder answers with one
pulse on ``i_mb_crsp_valid`` and the data on ``i_mb_crsp_data``. The core
side keeps the answer and raises its acknowledge. The bunch side copies the
answer when the acknowledge arrives, gives one pulse on ``o_mb_rsp_valid``
with ``o_mb_rsp_data`` and drops the request. The core drops its acknowledge
when it sees the request fall, and ``o_mb_req_ready`` rises again when the
bunch side sees the acknowledge fall. A request takes a few bunch cycles
plus the responder's time.

A request offered while ``o_core_in_reset`` is high is accepted and answered
one cycle later with ``o_mb_rsp_valid`` and ``o_mb_rsp_not_ready`` both high.
It never reaches the core, and ``o_mb_rsp_data`` keeps its previous value.
``o_core_in_reset`` is high while the core has not yet left ``i_rst_n`` and
during every soft-reset handshake, from the stop of the crossings to the
release of the bunch side. A request that is waiting for its answer when
``o_core_in_reset`` rises is completed at once with not-ready. Note that the
core may already have carried out such a request, so repeat a write that was
answered not-ready.

The responder must answer every ``o_mb_creq_valid`` exactly once, unless
``o_core_abort`` rises first. In that case it drops the request and never
answers it, because the core side of the mailbox is cleared with the other
crossings.

Level synchronizers
-------------------

``gr_sync_bit`` is a bank of two-flop synchronizers. An input that is held
for three destination cycles appears at the output within three destination
edges. Each bit is synchronized alone, so a value of several bits can be
seen in a mixed state for one cycle while it changes. Use the banks for
levels such as the derandomizer high-water mark, not for pulses or counts.

The bunch-to-core bank carries the trigger masks in the continuous build, one
bit per channel. In the train build it carries one bit, ``chain_dropping`` of
``gr_dchain``, at whose rise ``gr_evb`` ends the map that it copies.

Counts
------

The count crossing carries event counts from core pulses to bunch-domain
increments, here the column fault counts of ``gr_wilk`` and ``gr_ped``, the
low-gain picks of ``gr_wilk`` and, in the continuous build, the lost
closures of ``gr_tp`` and the fine counts. Each
count is kept in the core as a ``COUNT_W``-bit running total, registered in
Gray code and passed through the core-to-bunch level bank. Because the registered Gray value changes one bit at a time, a sample
taken while it changes reads either the old or the new total. The bunch side
converts the sample back to binary and presents the difference to the
previous sample on ``o_counts_c2b`` for one bunch cycle, so several pulses
within one bunch period arrive as one increment of that size instead of
being lost.

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - pulses per bunch period
     - at most ``2^COUNT_W - 1`` (15 continuous, 127 train); columns end at
       least 12 core cycles apart, which gives at most 7 at 384 MHz against
       5 MHz, and ``gr_tp``, the fine counts and the low-gain picks pass at
       most one pulse per core cycle, at most 10 at 384 MHz against 40 MHz
       and 77 against 5 MHz, so the train build takes 7-bit totals
   * - latency
     - the increment is presented within seven bunch edges of the pulse, and
       the counter in ``gr_cfg`` adds it at the next edge
   * - resets
     - the totals and the bunch-side sample are cleared by ``i_rst_n`` only,
       so a soft reset of either domain never adds or drops a count; counts
       in flight when ``i_rst_n`` falls are dropped

Soft-reset handshake
--------------------

``gr_sreset_hs`` resets one domain, or both, without ``i_rst_n``.
``gr_cfg`` requests it with a one-cycle pulse on ``i_bx_sreq`` (bunch
domain), on ``i_core_sreq`` (core domain) or on both. Requests of both kinds
that are pending together are served by one handshake that resets both
domains. A request that arrives during a handshake is kept and served by the
next one. The handshake runs in the following phases.

.. list-table:: Handshake phases
   :header-rows: 1

   * - Phase
     - Bunch side
     - Core side
   * - 1
     - ``o_up_hold`` rises. For a bunch reset, the handshake waits for
       ``i_up_idle``, so ``gr_uplink`` ends its frame first.
     - ---
   * - 2
     - ``o_bx_quiesce`` rises, the bunch side of every crossing stops and a
       request level goes to the core
     - ---
   * - 3
     - ---
     - ``o_core_abort`` rises, the core side of every crossing is cleared,
       ``o_core_srst_n`` falls for a core reset, and one cycle later the
       acknowledge goes back
   * - 4
     - ``o_bx_free_core_cols`` pulses, the bunch side of every crossing is
       cleared and ``o_bx_srst_n`` falls for a bunch reset; one cycle later
       the request drops
     - ---
   * - 5
     - ---
     - the core is released and drops its acknowledge
   * - 6
     - the bunch side is released, ``o_sreset_done`` pulses and
       ``o_up_hold`` falls
     - ---

Both sides of every crossing are therefore in clear at the same time, the
bunch side stops before the core clears, and the core is released while the
bunch side is still in clear. After phase 5 the core units can write into
the core-to-bunch FIFOs, and those entries are kept. ``o_sreset_done`` gives
one pulse for each reset domain, with ``o_sreset_which`` low for the bunch
and high for the core, so a handshake that resets both gives a bunch pulse
and a core pulse on the next cycle. ``o_sreset_busy`` is high from a request
until the end of its handshake.

At 40 MHz and 384 MHz, ``o_sreset_done`` follows the request pulse by at
most 9 bunch cycles, plus the wait for the uplink frame, and the testbench
checks the limit of 12 bunch cycles that the specification sets. ``o_core_abort`` is a
level that stays high from phase 3 to phase 5, and the core units stay idle
while it is high. ``i_rst_n`` during a handshake ends it without
``o_sreset_done``, and the request is lost.

.. list-table:: gr_sreset_hs ports
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Function
   * - ``i_clk_bx``, ``i_bx_rst_n``
     - in
     - ---
     - bunch clock and hard reset
   * - ``i_bx_sreq``
     - in
     - bunch
     - pulse, bunch soft reset requested
   * - ``i_core_sreq``
     - in
     - bunch
     - pulse, core soft reset requested
   * - ``i_up_idle``
     - in
     - bunch
     - ``gr_uplink`` is between frames
   * - ``o_up_hold``
     - out
     - bunch
     - ``gr_uplink`` starts no new frame
   * - ``o_bx_quiesce``
     - out
     - bunch
     - bunch units stop writing into the crossings and drop their stream work
   * - ``o_bx_free_core_cols``
     - out
     - bunch
     - pulse, ``gr_colmgr`` frees every column handed to the core
   * - ``o_bx_xclr``
     - out
     - bunch
     - clear of the bunch side of every crossing
   * - ``o_bx_srst_n``
     - out
     - bunch
     - reset of the soft-resettable bunch units
   * - ``o_core_in_reset``
     - out
     - bunch
     - the mailbox answers not-ready
   * - ``o_sreset_done``, ``o_sreset_which``
     - out
     - bunch
     - pulse per reset domain at the end; 0 bunch, 1 core
   * - ``o_busy``
     - out
     - bunch
     - a request is pending or a handshake runs
   * - ``i_clk_core``, ``i_core_rst_n``
     - in
     - ---
     - core clock and hard reset
   * - ``o_core_abort``
     - out
     - core
     - core units abort and drop their queued work
   * - ``o_core_xclr``
     - out
     - core
     - clear of the core side of every crossing
   * - ``o_core_srst_n``
     - out
     - core
     - reset of the soft-resettable core units

gr_xdom ports
-------------

``gr_xdom`` takes the widths and depths as parameters: ``STREAM_W``,
``B2C_DEPTH_LOG2`` (3), ``RET_W``, ``RET_DEPTH_LOG2`` (3), ``UPW_W`` (34),
``UPF_DEPTH_LOG2`` (4), ``REQ_W``, ``RSP_W``, ``LEVELS_C2B``, ``LEVELS_B2C``,
``COUNTS_C2B``, ``COUNT_W`` (4, 7 in the train build), ``TP_ARRAY`` (0), ``TS_W`` (9),
``TP_SLOT_W`` (6), ``TP_ENTRY_W`` (38), ``FINE_MSG`` (0), ``FINE_MSG_W``
(15), ``FINE_MSG_DEPTH_LOG2`` (2) and ``TAB_MSG_W`` (34). Ports with ``_w_`` belong to the writing domain and ports
with ``_r_`` to the reading domain of their FIFO.

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Clock
   * - clocks and reset
     - ``i_clk_bx``, ``i_clk_core``, ``i_rst_n``
     - ---
   * - domain resets
     - ``o_bx_rst_n``, ``o_bx_srst_n``
     - bunch
   * -
     - ``o_core_rst_n``, ``o_core_srst_n``
     - core
   * - soft reset
     - ``i_bx_sreq``, ``i_core_sreq``, ``i_up_idle``, ``o_up_hold``,
       ``o_bx_quiesce``, ``o_bx_free_core_cols``, ``o_bx_xclr``,
       ``o_core_in_reset``, ``o_sreset_done``, ``o_sreset_which``,
       ``o_sreset_busy``
     - bunch
   * -
     - ``o_core_abort``
     - core
   * - stream, bunch to core
     - ``i_b2c_w_valid``, ``o_b2c_w_ready``, ``i_b2c_w_data``,
       ``o_b2c_w_level``
     - bunch
   * -
     - ``o_b2c_r_valid``, ``i_b2c_r_ready``, ``o_b2c_r_data``,
       ``o_b2c_r_level``
     - core
   * - returned columns, core to bunch
     - ``i_ret_w_valid``, ``o_ret_w_ready``, ``i_ret_w_data``,
       ``o_ret_w_level``
     - core
   * -
     - ``o_ret_r_valid``, ``i_ret_r_ready``, ``o_ret_r_data``,
       ``o_ret_r_level``
     - bunch
   * - uplink words, core to bunch
     - ``i_upf_w_valid``, ``o_upf_w_ready``, ``i_upf_w_data``,
       ``o_upf_w_level``
     - core
   * -
     - ``o_upf_r_valid``, ``i_upf_r_ready``, ``o_upf_r_data``,
       ``o_upf_r_level``
     - bunch
   * - mailbox
     - ``i_mb_req_valid``, ``o_mb_req_ready``, ``i_mb_req_data``,
       ``o_mb_rsp_valid``, ``o_mb_rsp_data``, ``o_mb_rsp_not_ready``
     - bunch
   * -
     - ``o_mb_creq_valid``, ``o_mb_creq_data``, ``i_mb_crsp_valid``,
       ``i_mb_crsp_data``
     - core
   * - levels, core to bunch
     - ``i_levels_c2b`` in, ``o_levels_c2b`` out
     - core in, bunch out
   * - levels, bunch to core
     - ``i_levels_b2c`` in, ``o_levels_b2c`` out
     - bunch in, core out
   * - counts, core to bunch
     - ``i_counts_c2b`` in, ``o_counts_c2b`` out
     - core in, bunch out
   * - bunch count, result array
     - see `Trigger primitives`_
     - both
   * - column messages
     - see `Fine time stamps`_
     - both
   * - table messages and epoch
     - see `Table signature`_
     - both

The bunch side of each FIFO is stopped by ``o_bx_quiesce`` inside
``gr_xdom``, so a bunch unit never sees a transfer offered during a
handshake, even if it has not yet reacted to ``o_bx_quiesce``.

Trigger primitives
------------------

The continuous build sets ``TP_ARRAY``, which adds the bunch count and the
result array. The train build leaves them out, and ``o_core_ts`` and
``o_tp_r_data`` read 0.

The bunch count arrives from ``gr_tplink`` as a registered Gray code and
passes through one two-flop synchronizer per bit. It changes by one every
bunch clock, so a sample taken while it changes reads either the old or the
new count. A new count reaches the synchronizer up to one core period after
the bunch edge, which gives the tagging window of the pulses (see Pulses and
energies in ``doc/interface.rst``). The binary copy on ``o_core_ts`` is
decoded from the synchronizer without a register, so it has the same depth
as the discriminator synchronizers of ``gr_tp``. Only ``i_rst_n`` resets the
synchronizer.

``gr_tp_array`` holds 64 entries of ``tp_entry_t`` in flops. The core writes
entry ``i_tp_w_slot`` at the rising core edge where ``i_tp_w_valid`` is high.
The bunch side puts the slot on ``i_tp_r_slot`` after a rising bunch edge,
and the read register takes the entry at the next falling bunch edge and
drives ``o_tp_r_data``. Every crossing path ends in that register. The entry
of a bunch is written when the core's count passes the bunch plus 35, and
read when the bunch count passes it plus ``L - 1`` with ``L`` of 38 or more,
so an entry is stable for about two bunch clocks before the read and for
more than 30 bunch clocks after it. A read that finds an entry being
rewritten would need a latency outside that range. The array has no reset,
and it is left out of the handshake's clear, because the core writes it
every bunch through a bunch soft reset and ``gr_tplink`` checks the tag of
every entry it takes.

.. list-table:: Trigger-primitive ports
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Function
   * - ``i_ts_gray``
     - in
     - bunch
     - bunch count in Gray code, from a register
   * - ``o_core_ts``
     - out
     - core
     - bunch count in binary
   * - ``i_tp_w_valid``, ``i_tp_w_slot``, ``i_tp_w_data``
     - in
     - core
     - array write
   * - ``i_tp_r_slot``
     - in
     - bunch
     - entry to read at the next falling edge
   * - ``o_tp_r_data``
     - out
     - bunch, falling edge
     - entry read

Fine time stamps
----------------

The continuous build sets ``FINE_MSG``, which adds the column-message FIFO
from ``gr_colmgr`` to ``gr_fine``. It is a ``gr_afifo`` of
``2^FINE_MSG_DEPTH_LOG2`` (4) entries of ``fine_msg_t`` (``FINE_MSG_W``,
15 bits), cleared with the other FIFOs in the soft-reset handshake. Its
bunch side is stopped while ``o_core_in_reset`` is high, which covers the
handshake and the time after ``i_rst_n`` until the core is seen out of
reset, and ``gr_colmgr`` offers no message then. Those bunches therefore
have no message. In the train build the FIFO is not built and its outputs
read 0.

The FIFO is never full. ``gr_colmgr`` writes at most one message per bunch
clock, and ``gr_fine`` takes every message in the cycle it appears, except
while the core is in reset, when the bunch side is stopped as well. A
message written at a bunch edge is read three to four core cycles later,
before the next bunch edge at any ratio of 384 MHz to 40 MHz, and its space
returns to the writer two to three bunch edges after that read. At a write
the writer therefore sees at most three earlier messages, and the fourth
entry is free. ``gr_colmgr`` asserts that the FIFO has room whenever it
writes.

.. list-table:: Column-message ports
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Function
   * - ``i_fmsg_w_valid``, ``o_fmsg_w_ready``, ``i_fmsg_w_data``
     - in, out, in
     - bunch
     - write side
   * - ``o_fmsg_r_valid``, ``i_fmsg_r_ready``, ``o_fmsg_r_data``
     - out, in, out
     - core
     - read side, from the head register

A message is written at the bunch edge that opens its column and reaches
``gr_fine`` three to four core cycles later, before the reference edge of
the next bunch has been read. The message of a bunch is therefore in the
history before any hit of that bunch can be placed.

The lock level of ``gr_fine`` crosses to ``gr_cfg`` as one more bit of the
core-to-bunch level bank, and the four fine counts as four more counts of
the count crossing. Each is at most one per core cycle, which gives at most
10 per bunch period at 384 MHz against 40 MHz.

Interpolator inputs
~~~~~~~~~~~~~~~~~~~

The 65 ready lines and the lock line are asynchronous to both clocks. Each
passes through its own ``gr_cell_sync`` of two stages on the core clock,
reset to 0, inside ``gr_fine_read``. Each ready line is a level that holds
until its register is cleared, so a line that rises while it is sampled is
seen one cycle later at most. ``gr_fine`` trusts no ready line for five
cycles after it selects the register, which covers the clear, the
clear-to-ready time and both stages. The taps and the latched counts are not
synchronized. They are stable from the rise of the ready line until the
clear, and the select reaches them through the interpolator's multiplexer,
so they are ordinary inputs of the core clock, constrained by the
select-to-data time.

``o_fine_count_fall`` is the one register of the core domain that the
falling edge loads. It takes ``o_fine_count_rise``, a path of half a core
period (1.3 ns) with no logic. Both count registers drive the pins without
logic behind them, so that every copy the interpolator latches changes one
bit at a time.

Table signature
---------------

The table messages of ``gr_tabcrc`` cross to ``gr_cfg`` one at a time on a
two-phase handshake. ``o_tab_msg_ready`` is high while the crossing is idle,
and a message offered then is taken in that cycle. Taking it loads the core
data register (``tab_data_r``) and toggles the request level. The bunch side
sees the toggle through a ``gr_sync_bit``, copies the data register, gives
one pulse on ``o_tab_msg_valid`` with the copy on ``o_tab_msg``, and returns
the request level as its acknowledge. The copy holds until the next message.
The core side is idle again when the acknowledge, through its own
synchronizer, equals the request. The data register changes only while the
crossing is idle, so it is stable from the toggle until the acknowledge
returns. A message reaches ``gr_cfg`` within three bunch clocks, and the
crossing is free again two to three core cycles after that.

The restart epoch of ``gr_cfg`` is a level and crosses to ``o_tab_epoch``
through a ``gr_sync_bit`` of its own on the core clock.

Only ``o_core_rst_n`` and ``o_bx_rst_n`` reset this crossing. It is not
stopped or cleared by the soft-reset handshake, so a message in flight
during a soft reset of either domain arrives once. ``gr_cfg`` takes the hard
reset only and can take a message in any bunch clock. Both sides reset to
level 0, and the core side leaves reset after the bunch side, so no message
is seen after ``i_rst_n``.

.. list-table:: Table-signature ports
   :header-rows: 1

   * - Port
     - Dir
     - Clock
     - Function
   * - ``i_tab_msg_valid``, ``o_tab_msg_ready``, ``i_tab_msg``
     - in, out, in
     - core
     - message offered by ``gr_tabcrc``, taken in a cycle with both high
   * - ``o_tab_msg_valid``, ``o_tab_msg``
     - out
     - bunch
     - one pulse per message, data held until the next message
   * - ``i_tab_epoch``
     - in
     - bunch
     - restart epoch of ``gr_cfg``
   * - ``o_tab_epoch``
     - out
     - core
     - the epoch after two core flops

Discriminator capture
---------------------

``gr_sync_rf`` captures asynchronous inputs for ``gr_trig``. Each bit
passes through a catch cell (when ``CATCH`` is 1), a flop on the rising edge
of the bunch clock and a flop on the falling edge, which drives ``o_q``. The
catch cell ``gr_cell_catch`` is a flop set by the pulse itself and cleared
at every rising edge while the pulse is low. Its output is therefore high at
the rising edge that ends every bunch period in which the pulse was high,
for any pulse of at least 1 ns. The value for the period that ends at rising
edge ``k`` appears on ``o_q`` at the falling edge after edge ``k``.

Two cases need care. A pulse that is high across a rising edge is seen in
both periods. A pulse that starts within the setup and hold window of a
rising edge is seen in the next period, and may be seen in the current one
as well. With ``CATCH`` at 0 the input is sampled at the rising edge, for
levels such as the gain bits.

Cell wrappers
-------------

.. list-table::
   :header-rows: 1

   * - Cell
     - Parameters
     - Function
   * - ``gr_cell_sync``
     - ``STAGES`` (2), ``RESET_VALUE`` (0), ``FALLING_EDGE`` (0)
     - the synchronizer flop chain, with a synchronous reset
   * - ``gr_cell_catch``
     - ---
     - pulse catch flop, set by ``i_pulse``, cleared by ``i_clk``
   * - ``gr_cell_rst_sync``
     - ---
     - two-domain reset synchronizer
   * - ``gr_cell_tmr``
     - ``WIDTH``, ``RESET_VALUE``
     - one copy of a triplicated register, kept as its own module so that
       synthesis neither flattens nor merges the copies
   * - ``gr_ram_sp``
     - ``WIDTH``, ``DEPTH``
     - one-port RAM without write mask

``gr_ram_sp`` reads with ``i_en`` high and ``i_we`` low, and gives the data
on ``o_rdata`` one cycle later. ``o_rdata`` holds it until the next read,
also across write and idle cycles. Never rely on the contents before you
have written them. The simulation model leaves unwritten words unknown.
Define ``GR_RAM_MACROS`` for synthesis, and the arrays larger than 4,096
bits are mapped to the ASAP7 macros as below. Smaller arrays stay in flops.
Any other size above 4,096 bits stops elaboration with an error.

.. list-table:: RAM mapping with GR_RAM_MACROS
   :header-rows: 1

   * - Size
     - Macros
   * - at most 128 words of at most 64 bits (128 × 64, 72 × 64)
     - one ``fakeram7_128x64``
   * - at most 1,024 words of at most 34 bits (512 × 34, 576 × 26)
     - one ``fakeram7_256x34`` per 256 words, selected by the upper address
       bits
   * - 1,025 to 2,048 words of at most 39 bits (2,048 × 12)
     - one ``fakeram7_2048x39``

Timing constraints
------------------

Declare the two clocks asynchronous, or constrain the paths between them
with a maximum delay of one core period and no hold check. The paths are the
Gray pointers into the first synchronizer flops, the FIFO storage through the
read multiplexer into the head register (``head_data_r``), the mailbox
request and answer registers into the copies on the other side, and the
level inputs into their synchronizers. Each of
these sources is stable for at least one synchronizer delay before its
destination uses it, so a maximum delay is the only requirement. Keep the two
flops of each ``gr_cell_sync`` next to each other.

The continuous build adds two such paths. The bunch count's Gray register
(``gray_r`` in ``gr_tplink``) goes into its synchronizer (``u_ts_to_core``),
as the level inputs do. Constrain this path with the maximum delay even if
you declare the clocks asynchronous, because the tagging window of the
pulses depends on it. The result array (``entry_r`` in ``gr_tp_array``)
goes through the read multiplexer into the read register (``read_r``), which
the falling bunch edge loads. An entry is stable for more than one bunch
clock before that edge, so the maximum delay of one core period leaves a wide
margin. The mask levels use the bank ``u_levels_to_core``, whose inputs come
from one bunch register in ``gr_core``.

In the train build the bank ``u_levels_to_core`` takes ``chain_dropping``
straight from the register ``drop_r`` of ``gr_dchain``. Bound this path in the
same way as the mask levels.

The table messages add the data register (``tab_data_r``) into its bunch copy
(``tab_msg_r``), and the request, acknowledge and epoch levels into their
synchronizers (``u_tab_req_sync``, ``u_tab_ack_sync``, ``u_tab_epoch_sync``),
in both builds.

The column-message FIFO adds the same paths as the other FIFOs. The
interpolator's taps and latched counts are core-clock inputs whose input
delay is the select-to-data time of 1.8 ns after the edge that changes
``o_fine_sel``. The ready and lock lines go straight into their
synchronizers and need no constraint beyond a false path. The path from
``o_fine_count_rise`` to the falling-edge register has half a period.

Verification
------------

The tests are in ``dv/units/xdom`` and ``dv/units/cells``. Run them with
``make test-unit UNIT=xdom`` and ``make test-unit UNIT=cells``.

``tb_xdom`` drives all three FIFOs with random valid and ready rates that
change every few hundred bunch cycles, including a phase in which the
readers stall and every FIFO fills. A scoreboard per FIFO checks the order
and that no entry is lost or repeated. Entries are dropped only at a core
clear or at ``i_rst_n``. The mailbox runs with a responder of random delay
that drops its request at ``o_core_abort``. Bunch, core and combined soft
resets, and requests during a handshake, are issued in traffic, and
``i_rst_n`` is pulsed three times in traffic. Each producer and consumer
attempts a transfer in the first cycle after every reset and clear. The runs
cover 384 MHz against 40 MHz and 5 MHz, clock ratios close to 1 both ways,
clock jitter and a random start state.

``tb_xdom`` also builds the trigger-primitive crossings. It counts bunches
in Gray code on the bunch side and checks that the core's copy steps forward
only and lags by no more than the synchronizer delay. The core writes the
entry of every bunch three bunches later, the bunch side reads the entry of
eight bunches back on every falling edge, and the read data must equal the
last entry written. Where the core clock is more than three times faster
than the bunch clock, the tag read must also be the bunch eight back.

``tb_xdom`` also drives the column-message FIFO with one message per bunch
clock and a reader that is always ready, and checks that ``o_fmsg_w_ready``
never falls outside a handshake.

``tb_xdom`` ties the table-signature inputs to 0. The handshake carries
assertions in ``gr_xdom``: the data register is stable while a request is
out, the bunch side gives exactly one pulse per message taken, and the data
it gives is the data sent. The messages themselves are exercised with
``gr_tabcrc`` and ``gr_cfg`` in the top-level runs.

``tb_cells`` checks the RAM wrapper against a model, with and without the
macro mapping, and the capture path with pulses of 1 ns and more at random
phases against the rules above.

.. list-table:: Results
   :header-rows: 1

   * - Test
     - Runs
     - Result
   * - ``tb_xdom`` in the simulator
     - 11 in ``tests.txt``, 125 more seeds
     - all pass
   * - ``tb_xdom`` in Verilator
     - 5 seeds
     - all pass
   * - ``tb_cells`` in the simulator and Verilator
     - 4 and 3 seeds
     - all pass
