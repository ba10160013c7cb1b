Gustavia-ROC interface specification
====================================

Gustavia-ROC is the digital back end of a SiPM readout chip. This document
specifies what you see at its ports and registers. It is written so that a
reference model and a testbench can be built from it without the RTL. Types
and constants named here are defined in the package ``gr_pkg``
(``rtl/pkg/gr_pkg.sv``), and register addresses also in ``sw/gr_regs.h``.

Two tops are built from the same units:

.. list-table::
   :header-rows: 1

   * - Top
     - Channels
     - Columns
     - Core clock
     - Bunch clock
     - Readout
   * - ``gr_cont_top``
     - 64
     - 32
     - 384 MHz
     - 40 MHz
     - 32-bit framed uplink, one word per bunch clock
   * - ``gr_train_top``
     - 36
     - 16
     - 384 MHz
     - 5 MHz
     - daisy-chained single line with token

Clocks and resets
-----------------

The bunch clock ``i_clk_bx`` drives capture, matching, configuration and the
output. The core clock ``i_clk_core`` drives conversion, pedestals and event
building. The two clocks are asynchronous. Every transfer between them goes
through the crossings described in ``doc/crossings.rst``.

``i_rst_n`` is the external reset, active low, asynchronous to both clocks.
It passes through the two-domain reset synchronizer of the SPIROC digital
part (Section III, Master reset of digital part): two bunch-clock flops give
the bunch-domain reset, and two core-clock flops behind them give the
core-domain reset. The core therefore leaves reset two core cycles after the
bunch domain. Both clocks must run while ``i_rst_n`` is low for at least four
bunch clock periods. Every register inside the units is reset synchronously.

After ``i_rst_n`` every register holds its reset value, both pedestal tables
are rewritten with their defaults (this takes 128 core cycles, during which
the core accepts no stream entry), and the first entry the core receives is a
CONFIG entry with the register values.

Each domain can also be reset alone through the self-clearing bits of
``SOFT_RESET``. The bit acts after the I2C STOP of the write that set it.

.. list-table:: Reset of one domain
   :header-rows: 1

   * - Reset
     - What is reset
     - What is kept
     - What you see
   * - Bunch soft reset
     - ``gr_trig`` (rate counters and automatic masks), ``gr_colmgr`` (every
       column freed and erased), ``gr_l1m`` (pending list, accept queue,
       overflow records), ``gr_uplink`` (after the frame in progress),
       ``gr_dchain``, ``gr_tplink`` (BCID history)
     - ``gr_cfg`` and its registers, counters and shadows; ``gr_fcmd``
       (BCID, orbit, TS, event counter); a pending ``cmd_error``; the core
       settings snapshot; the
       core; the trigger-primitive bunch count and result array
     - ``o_col_erase`` for every column not free; events accepted before and
       during the handshake are lost and numbered, so the next frame's event
       number skips them (see `Events lost to a soft reset`_); ``o_tp_data``
       sends the idle word until the link has started again; hits of the
       bunches without a column message count in ``CNT_FINE_NO_BUNCH``
   * - Core soft reset
     - ``gr_wilk`` (conversion aborted), ``gr_ped`` datapath and any
       statistics run (aborted, flagged), ``gr_evb`` (derandomizer emptied),
       ``gr_tp`` (TOT counters, holding queues, sums), ``gr_fine``
       (history, queues, stamps and column owners)
     - Pedestal tables and accumulators, core counters, trigger-primitive
       settings
     - a frame in progress is padded and closed as under `Cut frames`_;
       every column held by the core is freed and erased by ``gr_colmgr``;
       the events in the core and the accepts taken during the handshake
       are lost (see `Events lost to a soft reset`_); ``o_tp_data`` sends
       error words for the bunches ``gr_tp`` did not finalize; columns of
       bunches before the reset send time 0x800 in interpolator mode (see
       `Fine time stamps`_)
   * - ``i_rst_n``
     - everything
     - nothing
     - idle words on the uplink and on ``o_tp_data``, every column erased
   * - ``TP_CTRL.ENABLE`` cleared
     - nothing
     - everything
     - ``o_tp_data`` sends the idle word from the bunch in which it is in
       force; ``gr_tp`` goes on finalizing into the array
   * - ``TP_CTRL.ENABLE`` set
     - nothing
     - everything
     - the link starts, sends ``L + 2`` idle words and then describes every
       bunch from the third one in which it is in force

A soft reset is a handshake. The bunch domain stops writing into the
crossings and raises a request. The core aborts its conversion, drops its
queued entries and every event in the derandomizer, complete or not, and
acknowledges. This happens for a soft reset of either domain. The bunch domain then frees every column
held by the core, both sides of every crossing are cleared together, and the
target domain's units are held in reset. The request then drops, the core is
released and acknowledges the release, and the bunch domain is released last.
For a bunch soft reset no frame starts from the fourth bunch clock after
the one in which ``gr_cfg`` sees the STOP, and the handshake starts once
``gr_uplink`` is between frames. No column is opened and
no accept is matched while a handshake is in progress. Accepts that arrive
meanwhile are numbered and lost. No FIFO pointer moves backwards outside the
handshake. The bunch clock in which the handshake ends comes at most 12
bunch clocks after the one in which ``gr_cfg`` sees the STOP (at most 8
bunch clocks after the STOP on the pins, for the synchronizers and the spike
filter), or, when a frame is in progress then or starts in the next three
bunch clocks, at most 12 bunch clocks after that frame's last word.
``STATUS.SRESET`` is high during the handshake.

The first stream entry after every soft reset and after ``i_rst_n`` is a
CONFIG entry. After ``i_rst_n`` it holds the applied snapshot; after a soft
reset it repeats the last CONFIG entry sent to the core before the reset,
which is the one that applies to the events still queued (never the register
values, which may not have been applied yet). The core therefore
never converts an event with settings other than those in force when the
event was accepted.

Events lost to a soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the continuous build an event is lost to a soft reset when its accept was
numbered and no frame will carry its number. These are:

* the events in the core and in the uplink FIFO, complete or not (a frame
  that has started is cut and sent, so its event is not lost);
* the head queue entry cut by a core soft reset (see `Column ownership`_);
* after a bunch soft reset, every event and overflow record in the accept
  queue;
* every accept numbered during the handshake. An accept in the bunch clock
  in which the handshake ends is taken.

The events queued before a core soft reset are kept and sent after it, and
they are older than the accepts lost during its handshake. The ``soft_reset``
flag (header 1 bit 15) is therefore placed by the following rule. A soft
reset is pending from the end of its handshake until a frame carries the
flag. The flag is set on the first frame that starts after the end of the
last pending handshake and whose event was accepted after every event lost
to a pending soft reset, except that a record beyond the overflow FIFO never
carries it, so the flag passes to the next frame. That frame ends every
pending soft reset, and no other frame carries the flag. In practice:

* If no accept was numbered during any pending handshake, the flag is on the
  first frame after the handshake, which after a core soft reset can be an
  event queued before it.
* Otherwise the flag is on the frame of the first accept taken after the
  last handshake that numbered one, and the queued events sent before it
  carry no flag.

``CNT_SRESET_LOST`` counts the lost events from the gaps in the frames' event
numbers. The uplink expects each frame's event number to be one more than
that of the previous frame (0 for the first frame after ``i_rst_n``), modulo
2^24. Every frame that starts while a soft reset is pending, the flagged
frame included, adds its gap ``(N - E) mod 2^24`` to the counter, where ``N``
is its event number and ``E`` the expected one. A gap of 2^23 or more means
that ``N`` is below ``E``, as after an ECR, and the frame then adds ``N``
instead (the numbers 0 to ``N - 1``, which no frame carried since the ECR).
Events lost before the ECR, after the last frame sent before it, are then not
counted. Each frame's addition is limited to 65,535 and the counter
saturates. The addition reaches the counter within three bunch clocks after
the frame's header 0 is sent. Frames that start while no soft reset is
pending add nothing, whatever their gap. A frame that starts in the bunch
clock in which a handshake ends counts as starting after it.

In the train build accepts are ignored, so no event is numbered during a
handshake. The ``soft_reset`` flag is on the first train event sent to the
core after the soft reset, and ``CNT_SRESET_LOST`` counts the no-map records
sent with the soft-reset bit (see `Chain readout`_).

Ports of gr_cont_top
--------------------

All bunch-domain inputs are sampled on the rising edge of ``i_clk_bx``
unless stated. All outputs are registered.

.. list-table::
   :header-rows: 1
   :widths: 18 6 6 10 60

   * - Port
     - Dir
     - Width
     - Clock
     - Function
   * - ``i_clk_bx``
     - in
     - 1
     - ---
     - bunch clock, 40 MHz
   * - ``i_clk_core``
     - in
     - 1
     - ---
     - core clock, 384 MHz
   * - ``i_rst_n``
     - in
     - 1
     - async
     - external reset, active low
   * - ``i_chip_id``
     - in
     - 8
     - static
     - chip-ID strap pins; bits 3:0 form the I2C address
   * - ``i_scl``
     - in
     - 1
     - async
     - I2C clock
   * - ``i_sda``
     - in
     - 1
     - async
     - I2C data in
   * - ``o_sda_oe``
     - out
     - 1
     - bx
     - I2C data pull-down: 1 drives SDA low
   * - ``i_fcmd``
     - in
     - 8
     - bx
     - fast command code, one per bunch
   * - ``i_disc``
     - in
     - 64
     - async
     - discriminator pulses, one per channel
   * - ``i_gain``
     - in
     - 64
     - async
     - gain bit per channel (1 = high gain)
   * - ``i_ext_trig``
     - in
     - 1
     - async
     - external trigger pulse
   * - ``i_trig_valid``
     - in
     - 1
     - async
     - trigger validation level
   * - ``i_noise_veto``
     - in
     - 1
     - bx, falling edge
     - noise veto for the previous bunch
   * - ``o_col_sel_en``
     - out
     - 1
     - bx
     - a column is selected for capture this bunch
   * - ``o_col_sel``
     - out
     - 5
     - bx
     - column selected for capture
   * - ``o_col_erase``
     - out
     - 32
     - bx
     - one bit per column: erase that column during this bunch
   * - ``o_chip_sat``
     - out
     - 1
     - bx
     - fewer free columns than the capture needs
   * - ``o_cal_pulse``
     - out
     - 1
     - bx
     - calibration pulse, one bunch long
   * - ``o_pwr_analog``
     - out
     - 1
     - bx
     - power enable of preamplifiers, shapers and discriminators
   * - ``o_pwr_adc``
     - out
     - 1
     - bx
     - power enable of the ramp and comparators
   * - ``o_pwr_link``
     - out
     - 1
     - bx
     - power enable of the serializer or line driver
   * - ``o_rd_col_en``
     - out
     - 1
     - core
     - a column is connected to the ADC
   * - ``o_rd_col``
     - out
     - 5
     - core
     - column connected to the ADC
   * - ``o_rd_time``
     - out
     - 1
     - core
     - 0 converts the stored charge, 1 the stored time
   * - ``o_ramp_reset``
     - out
     - 1
     - core
     - holds the ramp at its start level
   * - ``o_ramp_start``
     - out
     - 1
     - core
     - ramp running
   * - ``o_ramp_range``
     - out
     - 3
     - core
     - resolution of the column being converted, ``R - 8``, which sets the ramp
       slope
   * - ``o_rd_dual``
     - out
     - 1
     - core
     - 1 during a dual charge run: ``i_cmp`` compares the high-gain and
       ``i_cmp_low`` the low-gain sample (see `Automatic gain selection`_)
   * - ``i_cmp``
     - in
     - 64
     - async
     - comparator outputs, high once the ramp passes the stored value
   * - ``i_cmp_low``
     - in
     - 64
     - async
     - low-gain comparator outputs, used only while ``o_rd_dual`` is 1
   * - ``o_up_data``
     - out
     - 32
     - bx
     - uplink word to the serializer
   * - ``i_up_throttle``
     - in
     - 1
     - bx
     - holds off the start of the next frame
   * - ``o_tp_data``
     - out
     - 32
     - bx
     - trigger-primitive word to the second serializer, one every bunch
       clock (see `Trigger primitives`_)
   * - ``i_fine_ready``
     - in
     - 65
     - async
     - interpolator ready lines, one per hit register (bit ``ch``) and
       the reference register (bit 64) (see `Fine time stamps`_)
   * - ``o_fine_sel``
     - out
     - 7
     - core
     - interpolator register selected for reading, 0 to 64
   * - ``o_fine_clear``
     - out
     - 1
     - core
     - clear the register on ``o_fine_clear_sel``
   * - ``o_fine_clear_sel``
     - out
     - 7
     - core
     - register to clear, the one selected in the previous cycle
   * - ``i_fine_taps``
     - in
     - 32
     - core
     - latched taps of the selected register, valid one cycle after the
       select
   * - ``i_fine_coarse_rise``
     - in
     - 9
     - core
     - latched rise count of the selected register (Gray), valid one cycle
       after the select
   * - ``i_fine_coarse_fall``
     - in
     - 9
     - core
     - latched fall count of the selected register (Gray), valid one cycle
       after the select
   * - ``o_fine_count_rise``
     - out
     - 9
     - core
     - coarse count to the interpolator, Gray, changes at the rising core
       edge
   * - ``o_fine_count_fall``
     - out
     - 9
     - core, falling edge
     - the same count taken on the falling core edge
   * - ``i_fine_lock``
     - in
     - 1
     - async
     - DLL lock of the interpolator
   * - ``o_busy``
     - out
     - 1
     - bx
     - accept queue or derandomizer above its high-water mark

Ports of gr_train_top
---------------------

``gr_train_top`` has the ports of ``gr_cont_top`` with 36-bit ``i_disc``,
``i_gain``, ``i_cmp`` and ``i_cmp_low``, 4-bit ``o_col_sel`` and ``o_rd_col``, and 16-bit
``o_col_erase``. It has no ``o_up_data``, ``i_up_throttle``, ``o_tp_data`` and interpolator
ports, and adds the
DAQ handshake and the chain line. The bunch clock is 5 MHz.

.. list-table::
   :header-rows: 1
   :widths: 18 6 6 10 60

   * - Port
     - Dir
     - Width
     - Clock
     - Function
   * - ``i_start_acq``
     - in
     - 1
     - bx
     - start-acquisition level: high during the bunch train
   * - ``i_start_conv_n``
     - in
     - 1
     - bx
     - start-conversion, active low: its falling edge starts conversion
   * - ``i_start_readout``
     - in
     - 1
     - bx
     - start-readout, the token in: its rising edge starts readout
   * - ``o_end_readout``
     - out
     - 1
     - bx
     - end-readout, the token out: a pulse one bunch clock long
   * - ``o_dout``
     - out
     - 1
     - bx
     - chain data line
   * - ``o_dout_oe``
     - out
     - 1
     - bx
     - chain line driven by this chip

In the train build ``o_chip_sat`` is the saturation signal of the DAQ
handshake (see `Train build`_) and ``o_busy`` is high from the first trigger
of a train to the end of this chip's transmission.

Fast commands
-------------

One 8-bit fast command arrives per bunch on ``i_fcmd``. It carries a 4-bit
command in an extended Hamming code: bits 6:0 are a Hamming(7,4) code word
with bit ``i`` at position ``i+1``, and bit 7 makes the parity of all eight
bits even.

.. list-table::
   :header-rows: 1

   * - Bit
     - 7
     - 6
     - 5
     - 4
     - 3
     - 2
     - 1
     - 0
   * - Content
     - overall parity
     - d3
     - d2
     - d1
     - p4 = d1^d2^d3
     - d0
     - p2 = d0^d2^d3
     - p1 = d0^d1^d3

.. list-table:: Commands
   :header-rows: 1

   * - Data
     - Code
     - Command
     - Action
   * - 0
     - 0x00
     - IDLE
     - none
   * - 1
     - 0x87
     - BC0
     - BCID set to ``BC0_OFFSET``, orbit counter incremented
   * - 2
     - 0x99
     - ACCEPT
     - accept of this bunch
   * - 3
     - 0x1E
     - ACCEPT_BC0
     - ACCEPT and BC0 in the same bunch
   * - 4
     - 0xAA
     - CAL_PULSE
     - ``o_cal_pulse`` if ``CTRL.CAL_EN``
   * - 5
     - 0x2D
     - RESYNC
     - BCID set to ``BC0_OFFSET``; phase boundary
   * - 6
     - 0x33
     - ECR
     - event counter set to 0
   * - 7 to 15
     - ---
     - reserved
     - ignored like IDLE

Decoding follows the usual rules. The syndrome ``s = {s4, s2, s1}`` with
``s1 = c0^c2^c4^c6``, ``s2 = c1^c2^c5^c6`` and ``s4 = c3^c4^c5^c6``, and the
overall parity ``P`` of the eight bits, give: no error when ``s = 0`` and
``P = 0``; a single error when ``P = 1`` (bit ``s - 1`` is flipped, or bit 7
when ``s = 0``), which is corrected and counted in ``CNT_FCMD_SEC``; a
double error when ``s != 0`` and ``P = 0``, in which case the command is
dropped (taken as IDLE), counted in ``CNT_FCMD_DED``, and the next event
accepted after the dropped command carries ``cmd_error`` (an accept numbered
and lost in a soft-reset handshake does not take it), unless that event is an
overflow record beyond the overflow FIFO, which carries only its own two
flags.

The command sampled at the rising edge that starts bunch ``k`` belongs to
bunch ``k``. The whole decoded stream (accept, BC0, resync, ECR) is delayed by the capture pipeline depth of two
bunches, so the command of bunch ``k`` is acted upon together with the hits
of bunch ``k``. The BCID stamped on a column is therefore the BCID of its own
bunch, and latency 1 works. ``o_cal_pulse`` is not delayed: it is high during
bunch ``k + 1`` for a CAL_PULSE of bunch ``k``. ``CTRL.RUN`` is sampled with
the fast command at the edge that starts a bunch.

Counters kept by ``gr_fcmd``:

.. list-table::
   :header-rows: 1

   * - Counter
     - Width
     - Behaviour
   * - TS
     - 9
     - free running, +1 every bunch, never set; used only for matching
   * - BCID
     - 12
     - +1 every bunch, wraps at 4,096; BC0 and RESYNC set it to
       ``BC0_OFFSET`` for the bunch that carries them
   * - orbit
     - 16
     - +1 on every BC0, wraps
   * - event counter
     - 24
     - number of the next accept; +1 on each accept while running; ECR sets
       it to 0 for the next accept; wraps

In the continuous build a run starts when ``CTRL.RUN`` is set (after the
STOP of the write) and stops when it is cleared. Columns are opened and
accepts are numbered and matched only while running. The run level travels
with the delayed command stream, so the first column of a run is opened two
bunches after the first bunch of the run, and those two bunches are not
blind. Run start and every
RESYNC are phase boundaries (see `Shadow registers and phase boundaries`_).
The power enables are high while running or while ``CTRL.PWR_FORCE`` is set.

Analog side
-----------

Discriminators
~~~~~~~~~~~~~~

``i_disc`` carries asynchronous pulses of at least 1 ns. Each channel goes
through a catch cell, a flop on the rising bunch edge and a flop on the
falling bunch edge. The catch cell is set by the pulse and cleared at every
rising edge unless the pulse is still high, so it holds any pulse until the
next rising edge. The sample of bunch ``k`` is 1 if the discriminator was
high at any time during bunch ``k`` (from its starting rising edge to the
next). A pulse that starts within the flop's setup window of an edge is seen
in the next bunch. A hit is reported for bunch ``k`` when its sample is 1 and
the sample of bunch ``k - 1`` was 0. A pulse that overlaps several bunches,
or pulses in consecutive bunches, therefore give one hit, in the first of
those bunches. The double-pulse resolution is two bunches.

``i_gain`` is captured through the same two flops without the catch cell.
The gain bit of bunch ``k`` is the value sampled at the rising edge that ends
bunch ``k``. Hold it stable from the discriminator's rising edge to that
edge.

``i_ext_trig`` goes through the same catch path, without edge detection. Each
bunch whose external-trigger sample is 1, when ``TRIG_CTRL.EXT_EN`` is set,
is a hit on every channel not masked in ``CH_MASK`` or automatically; the
validation level applies to it as to any hit. ``i_trig_valid`` goes through the two flops without
the catch cell. When ``TRIG_CTRL.VALID_EN`` is set, the hits of bunch ``k``
are kept only if its sample for bunch ``k`` is 1.

A channel's hit is valid when it is not masked in ``CH_MASK``, not masked
automatically, and validated. The hits of bunch ``k`` are known at the
second rising edge after the bunch starts (the edge that starts bunch
``k + 2``).

Rate counters
~~~~~~~~~~~~~

Every channel counts its discriminator hits (before any mask, external
triggers excluded) over a window of ``RATE_WINDOW`` bunches. The windows run
back to back at all times, and the first bunch of a run starts a new one. At
the end of each window the counts restart from zero. If ``TRIG_CTRL.AUTOMASK_EN`` is set and a channel's count exceeds
``RATE_LIMIT`` within one window, the channel is masked automatically from
the next bunch. The mask is sticky: it stays until you write a 1 to its bit
in ``AUTOMASK``, and it is cleared by a bunch soft reset. Each channel masked
this way increments ``CNT_AUTOMASK`` once.

Noise veto
~~~~~~~~~~

``i_noise_veto`` is synchronous to the bunch clock and sampled on the
falling edge. A veto sampled in bunch ``k + 1`` cancels bunch ``k``: its
column is erased instead of committed. It never affects bunch ``k + 1``, so a
veto in the same bunch as a new hit erases only the previous bunch's column,
and the new hit is committed normally. Each sampled veto increments
``CNT_VETO``, except while a bunch soft reset holds ``gr_colmgr`` in reset.

Column select and erase
~~~~~~~~~~~~~~~~~~~~~~~

At each rising edge that starts bunch ``k``, ``gr_colmgr`` selects the first
free column (lowest number) within the active depth ``DEPTH`` and drives it
on ``o_col_sel`` with ``o_col_sel_en`` for the whole bunch. The analog memory
captures into the selected column. When no column is free, ``o_col_sel_en``
is low and bunch ``k`` is blind.

At the edge that starts bunch ``k + 2`` the column of bunch ``k`` is decided:

* committed, if it has at least one valid hit and no veto: its BCID (and in
  the train build its wrap count), hit bits and gain bits are stored and the
  column enters the pending list of ``gr_l1m``;
* otherwise erased: its bit of ``o_col_erase`` is high during bunch ``k + 2``
  and the column is free at once, so it may be selected at that same edge.

The analog memory must treat an erase and a select of the same column in the
same bunch as erase first, then capture. Only two columns are open
speculatively at any time (the columns of bunches ``k + 1`` and ``k + 2``).

A column is also erased for one bunch, and freed, when ``gr_l1m`` releases it
unmatched and when the core returns it after conversion. Several columns may
be erased in the same bunch.

A blind bunch whose hits turn out to include a valid hit, and which is not
vetoed, is recorded for matching and counted in ``CNT_BLIND``. A bunch in
which no column is opened because a soft-reset handshake is in progress is
not blind: it is neither counted (``CNT_BLIND``, ``CNT_DROPPED_HITS``) nor
recorded, so an event whose window covers it carries no ``data_lost``.
``o_chip_sat`` is high while fewer than two columns within the active depth
are free.

Conversion pins
~~~~~~~~~~~~~~~

``gr_wilk`` converts one column at a time, charge first and then time. For a
column it drives ``o_rd_col`` with ``o_rd_col_en``, holds them for both runs,
and drops ``o_rd_col_en`` after the time run. Each run has three phases, all
in core cycles:

#. ``o_ramp_reset`` high for ``RAMP_RESET`` cycles;
#. both low for ``RAMP_SETTLE`` cycles;
#. ``o_ramp_start`` high until the run ends; the Gray counter starts from 0
   at the rising core edge where ``o_ramp_start`` rises and counts once per
   core cycle up to ``2^R - 1``; the ramp stays high two further cycles so
   that the delayed counter copy reaches full scale.

``o_rd_time`` is 0 during the charge run and 1 during the time run. It
changes on the edge where ``o_ramp_reset`` rises and stays 1 between columns.
``i_rst_n`` and a core soft reset set it to 0; a bunch soft reset keeps it.
``o_rd_col`` reads 0 while ``o_rd_col_en`` is low, and both ramp outputs are
low when no column is converted.

The counter runs once per core cycle at every resolution, so the ramp must
sweep the full input range in ``2^R`` core cycles. ``o_ramp_range`` tells the
ramp which resolution the column uses, as the code ``r = R - 8`` (0 for
8 bits to 4 for 12 bits) of the CONFIG entry in force for the column. At
code ``r`` the ramp slope must be ``2^(4 - r)`` times the slope of a 12-bit
conversion. The output is registered. It takes the column's code on the edge
where ``o_ramp_reset`` rises for the charge run and keeps it until the next
column, so it changes only while ``o_ramp_reset`` is high.

.. list-table:: Value of ``o_ramp_range``
   :header-rows: 1

   * - Condition
     - Value
   * - after ``i_rst_n``, before the first column
     - 4 (12 bits)
   * - during both runs of a column
     - the column's code ``R - 8``
   * - between columns, through an abort and through a core soft reset
     - the code of the last column converted

``i_cmp`` is asynchronous. With the ramp at the slope that ``o_ramp_range``
selects, the comparator of a channel whose stored value is ``v`` (in LSB at
resolution ``R``, real valued) rises ``(v + d)`` core periods after the ramp
starts, with ``0 <= d < 1`` a sub-cycle delay. It falls during the next
``o_ramp_reset``. The captured code ``c`` satisfies
``|c - v| <= 1`` for ``0 <= v <= 2^R - 2``. Each comparator passes through a
two-flop synchronizer, and the code is taken from a copy of the counter
delayed by the synchronizer depth.

A run ends when every enabled comparator (the channels not masked in the
event's ``CH_MASK``) has fired, or when the counter reaches ``2^R - 1``. A
comparator that never fired gets the full-scale code ``2^R - 1`` and the
``conv_timeout`` flag. A comparator already high in the first synchronized sample after the
ramp starts gets code 0 and the ``conv_stuck`` flag. A channel's flags are the
OR of its charge and time runs. Codes leave ``gr_wilk`` scaled to 12-bit
weight (shifted left by ``12 - R``), so the full-scale code at 10 bits is
``1023 << 2 = 4092``.

Conversion time
~~~~~~~~~~~~~~~

At the port of ``gr_wilk`` a column takes ``2 (RAMP_RESET + RAMP_SETTLE +
2^R + 2) + C + 3`` core cycles at most, with ``C`` the number of enabled
channels drained after the time run, while ``gr_ped`` takes every entry as it
is offered. At the top the first column of an event takes one cycle more,
because ``gr_wilk`` takes the event's EVENT entry from the stream crossing in
a cycle of its own after the previous column has left, so single-column
events converted back to back start a column every ``2 (RAMP_RESET +
RAMP_SETTLE + 2^R + 2) + C + 4`` core cycles. The figures below are for the
default ramp counts (40 and 40), 64 channels and every comparator at full
scale. The ``measure_cont`` run of ``make test-unit UNIT=wilk`` measures the
period at ``gr_wilk``, and ``make conv-time`` measures it at the top.

.. list-table::
   :header-rows: 1

   * - R
     - Cycles per column at ``gr_wilk`` (at most)
     - Column period at the top, single-column events (at most)
     - Time per column at the top
     - Sustainable single-column accept rate
   * - 8
     - 743
     - 744
     - 1.94 µs
     - 516 kHz
   * - 9
     - 1,255
     - 1,256
     - 3.27 µs
     - 306 kHz
   * - 10
     - 2,279
     - 2,280
     - 5.94 µs
     - 168 kHz
   * - 11
     - 4,327
     - 4,328
     - 11.27 µs
     - 89 kHz
   * - 12
     - 8,423
     - 8,424
     - 21.94 µs
     - 46 kHz

The drain of a column can also stall while the uplink is still sending an
earlier frame. ``gr_evb`` shares the derandomizer port with the uplink
reader, which takes about one word per bunch clock then, and the drain loses
the cycles that ``gr_ped`` cannot absorb.

At 11 and 12 bits a 100 kHz rate of single-column accepts is not
sustainable; the derandomizer and accept queue fill, ``o_busy`` asserts, and
accepts beyond the queue leave as overflow records.

Power enables
~~~~~~~~~~~~~

In the continuous build ``o_pwr_analog``, ``o_pwr_adc`` and ``o_pwr_link``
are high while running or while ``CTRL.PWR_FORCE`` is set. The train build
pulses them as described under `Train build`_.

Matching
--------

Matching uses the 9-bit TS, never the BCID. Let ``L`` be the latency (1 to
255) and ``W`` the window (0 to 3) in force. An accept of bunch ``A`` matches
every pending column whose bunch ``t`` satisfies
``(A - L - t) mod 512 <= W``. The target bunch of the accept is ``A - L``.

* The pending list holds committed columns in capture order, at most one per
  bunch. Matching compares the four head entries only.
* A column goes to the earliest accept whose window covers it. A later accept
  with an overlapping window does not get it.
* A pending column of bunch ``t`` is released (erased and freed) at the end
  of the processing of bunch ``t + L + W``, when no later accept can match
  it. Release and matching never compete for a column, because the window of
  the accept of bunch ``t + L + W`` ends at ``t``.
* An accept always makes an event, even with no column (an empty record).
* If a bunch inside the window was blind with a valid hit, the event carries
  ``data_lost``.
* The event's header BCID is the BCID of the target bunch ``A - L``,
  correct across the 4,096 wrap and across at most one BC0 or RESYNC between
  the target bunch and the accept. It is computed from the BCID at ``A`` and
  the bunch and pre-jump value of the most recent BC0 or RESYNC.
* The event number is the event counter at the accept.

Each event holds at most four columns and is queued in the 16-entry accept
queue. The stream writer then sends, in accept order, an EVENT entry with
the column count, the event number, the header BCID and the flags, followed
by one COLUMN entry per matched column in capture order.

Accept queue full
~~~~~~~~~~~~~~~~~

One queue slot is kept for a CONFIG entry. An accept that finds 15 or more
entries queued (events and CONFIG entries together) becomes an overflow
record: it gets its event
number, leaves in order as an empty event with the ``overflow`` flag, and
its matching columns are released at once. Overflow records are counted on
the queue's last entry for ordering, and each record's event number, header
BCID and flags are stored in an 8-entry overflow FIFO. When that FIFO is also
full, the record is still counted and sent in order. Its header carries BCID
0, only the ``overflow`` and ``bcid_unknown`` flags, and the number one above
that of the record queued before it, which differs from its accept's number
when an ECR, or accepts lost in a soft-reset handshake, came between them.
Each overflow record increments ``CNT_OVERFLOW``. ``o_busy`` asserts when the accept queue holds ``AQ_HIGH_WATER`` or more entries, which leaves
room for the accepts the DAQ sends before it reacts.

Phase boundaries
~~~~~~~~~~~~~~~~

At a phase boundary (run start, RESYNC, and in the train build the rise of
``i_start_acq``) the bunch-domain shadows load from the register file, and
the core settings are snapshot into a CONFIG entry placed in the accept queue
in order with the events. When the previous boundary's CONFIG entry has not
yet left the queue and no accept came since, the new entry replaces it. When
the queue is full its last entry is a CONFIG entry, and a new boundary
replaces it even if overflow records are counted on it; those records then
carry the newer resolution. The shadows and the snapshot load in the bunch
after the boundary, and that load belongs to the boundary bunch: the boundary
bunch's column and blind record are kept, and the ``config_change`` window
counts from it. An accept in the boundary bunch itself is matched with the
settings before the boundary.

If the latency or the window changes at a boundary, every column pending at
that moment is released, the blind bunches recorded before it are forgotten,
and any accept of the next ``L_new + W_new`` bunches whose window reaches
back before the boundary leaves as an empty record with the
``config_change`` flag. Such a record takes no column; columns in its window
stay pending for a later accept or expire.

Conversion and event building
-----------------------------

The core receives the stream in order. A CONFIG entry takes effect for every
later entry. For each COLUMN entry ``gr_wilk`` converts the column (charge
then time) as soon as ``gr_evb`` has room for the column's worst case and the
previous column's drain is done. It then drains the channels in channel
order, one per core cycle (one every two cycles during a pedestal statistics
run). ``gr_ped`` processes each channel and ``gr_evb`` writes the column
word, the kept channel words and, at the event's end, the end-of-event word
and the two header words into the derandomizer. Each column is returned to
``gr_colmgr`` once its channels are written, and is then erased and freed.

A channel word carries the channel's hit bit from the COLUMN entry and the
gain of its charge code: the gain bit of the COLUMN entry in EXTERNAL, the
picked gain in the other modes (see `Automatic gain selection`_). Channels masked in the event's ``CH_MASK`` are neither waited for nor
written.

Pedestal subtraction and suppression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pedestal table holds one entry per channel and gain (index
``gain * channels + channel``):

.. list-table:: Pedestal table entry (64 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 63:61
     - ``res_tag``
     - 7
     - resolution the entry was measured at, ``R - 8``; 7 means any
   * - 60:53
     - reserved
     - 0
     - reads as written
   * - 52:48
     - ``nsig``
     - 12
     - N in quarter steps (0 to 31 is 0 to 7.75)
   * - 47:32
     - ``ped``
     - 0
     - pedestal, 12-bit weight with four fractional bits
   * - 31:16
     - ``rms``
     - 0
     - rms, same format
   * - 15:0
     - ``thr``
     - 0
     - threshold, same format

For a channel with charge code ``q`` (12-bit weight) and gain ``g`` (0 low,
1 high, which is also the index of the per-gain enables in the CONFIG
entry):

* if ``PED_CTRL`` enables subtraction for ``g``, the charge written is
  ``max(0, 16q - ped)`` rounded to the nearest integer (``(x + 8) >> 4``),
  else ``q``;
* if ``PED_CTRL`` enables suppression for ``g``, the channel is dropped when
  ``16q <= thr``; the comparison uses the raw code ``q``;
* the time code is written unchanged;
* if either is enabled for ``g`` and the entry's ``res_tag`` is neither 7
  nor the event's ``R - 8``, the event carries ``ped_stale``; the entry is
  still used.

In the train build a suppressed channel is written as zero charge and time
with its hit bit clear, so the map keeps its fixed layout.

Pedestal statistics
~~~~~~~~~~~~~~~~~~~

A statistics run measures every enabled channel's pedestal for one gain over
``2^K`` samples, ``K`` from 4 to 10. Start it through the indirect window
(target 2). In EXTERNAL each charge code drained from a column whose gain
bit for that channel equals the run's gain, and in the dual modes the code
of the run's gain of every drained channel (see `Pedestals and
statistics`_), is added to the bucket's sum and sum of squares while the
bucket has fewer than ``2^K`` samples, before subtraction. Events are built as usual meanwhile. The run ends when every
enabled bucket holds ``2^K`` samples, or on an abort. A run aborts with a
flag when a CONFIG entry changes the resolution or the gain mode. At the end every full bucket
is finalized, in integer arithmetic, with ``n = 2^K``, ``S = Σq`` and
``Q = Σq²``:

* ``ped = (16 S + 2^(K-1)) >> K``;
* ``var = ((n Q - S²) · 256) >> 2K``, exact, with eight fractional bits;
* ``rms = floor(sqrt(var))``, with four fractional bits;
* ``thr = min(65535, ped + ((nsig · rms) >> 2))``;
* ``res_tag = R - 8`` of the run's samples.

Finalization keeps the entry's ``nsig`` and reserved bits as they are at
the end of the run. An entry whose bucket did not fill is left
unchanged and listed in the unfilled mask. Every end of a run finalizes the
full buckets, including an abort, a resolution change and a core soft reset.
The run's state and status are reset only by ``i_rst_n``. Finalization holds
the stream between columns for about 4,600 core cycles. With rms from 0.5 to
20 LSB and 1,024 samples, ``ped / 16`` is within 1/32 LSB of NumPy's mean and
``rms / 16`` within 1/16 LSB plus ``1/(512 rms)`` of NumPy's population
standard deviation (the floor of the square root).

Derandomizer and busy
~~~~~~~~~~~~~~~~~~~~~

The derandomizer holds 512 words. An event becomes visible to the uplink
reader only when complete. ``o_busy`` also asserts while the derandomizer
holds ``DERAND_HW`` or more words (taken from the CONFIG entry). A full
derandomizer stops conversion, which fills the accept queue.

Truncation
~~~~~~~~~~

``TRUNC_LIMIT`` (4 to 511) bounds the total words of a frame. When an event
would exceed it, the column and channel words past ``TRUNC_LIMIT - 4`` are
dropped, the header carries ``truncated`` and the count of words actually
sent, and each column word counts only the channel words that were kept.
Each truncated event increments ``CNT_TRUNCATED``.

Uplink frame
------------

``o_up_data`` carries one 32-bit word per bunch clock. Between frames it
carries ``IDLE_WORD`` (``0xBCBCBCBC``). A frame is sent without any idle
word inside it:

.. list-table::
   :header-rows: 1

   * - Word
     - Count
     - Content
   * - header 0
     - 1
     - ``[31:28]`` 0xA, ``[27]`` time source, ``[26:24]`` ``R - 8``,
       ``[23:0]`` event number
   * - header 1
     - 1
     - ``[31:20]`` BCID, ``[19:9]`` flags, ``[8:0]`` total word count
   * - column word
     - one per matched column
     - ``[31:28]`` 0xC, ``[27:26]`` gain mode, ``[20:16]`` column,
       ``[9:8]`` bunch offset, ``[6:0]`` kept channel count, other bits 0
   * - channel word
     - one per kept channel, after its column word
     - ``[31:26]`` channel, ``[25]`` hit, ``[24]`` gain, ``[23:12]`` charge,
       ``[11:0]`` time (Wilkinson code, or stamp or 0x800, see `Time
       field`_)
   * - end of event
     - 1
     - ``[31:28]`` 0xE, ``[27:19]`` hit count, ``[18]`` truncated, ``[17]``
       conversion error (timeout or stuck), ``[16]`` data lost, ``[15:0]``
       event number bits 15:0
   * - CRC
     - 1
     - CRC-32 of the frame

The word count counts every word from header 0 to the CRC word, so an empty
event has four words and a single unsuppressed column of 64 channels has 69.
The bunch offset is the number of bunches from the column's bunch to the
target bunch (0 to ``W``), taken from the timestamps, so a BC0 inside the
window does not change it. The hit
count is the number of channel words with the hit bit set. Columns appear in
capture order.

.. list-table:: Flags (header 1 bits 19:9)
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 9
     - ``data_lost``
     - a bunch in the window was blind with a valid hit
   * - 10
     - ``overflow``
     - the accept found the accept queue full
   * - 11
     - ``truncated``
     - words were dropped at the truncation limit, or the frame was cut
   * - 12
     - ``cmd_error``
     - a fast command was dropped for a double error since the previous
       event
   * - 13
     - ``conv_timeout``
     - a comparator never fired in one of the event's columns (any converted
       channel, including one later suppressed or truncated)
   * - 14
     - ``conv_stuck``
     - a comparator was high at ramp start in one of the event's columns
   * - 15
     - ``soft_reset``
     - first frame after the events lost to a soft reset (see `Events lost
       to a soft reset`_)
   * - 16
     - ``config_change``
     - the window reached back before a latency or window change
   * - 17
     - ``ped_stale``
     - a pedestal entry of another resolution was used
   * - 18
     - ``bcid_unknown``
     - overflow record beyond the overflow FIFO
   * - 19
     - ``no_stamp``
     - the time source is the interpolator and a converted channel of the
       event has its hit bit set and no stamp (any converted channel,
       including one later suppressed or truncated)

The CRC is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value
0xFFFFFFFF, final inversion) over the bytes of every word from header 0
through the end-of-event word, each word most significant byte first. In
Python, ``zlib.crc32(b"".join(w.to_bytes(4, "big") for w in words))``.

A receiver frames by the header marker and the word count, never by content,
because a channel word can take any value.

Throttle and gap
~~~~~~~~~~~~~~~~

``i_up_throttle`` is sampled at each bunch edge. While it is high no new frame
starts; a frame in progress always completes. At least ``UPLINK_GAP``
(minimum 1) idle words separate two frames.

Cut frames
~~~~~~~~~~

When a core reset (soft or the handshake of a bunch soft reset) cuts a frame
that has started, ``gr_uplink`` sends ``FILL_WORD`` (``0xF1F1F1F1``) until the
announced word count less two, then an end-of-event word with the truncated
bit set, hit count 0 and the event number from header 0, then the CRC of
everything it sent. A frame is never started before both header words and
one further word are available. If the uplink FIFO runs dry inside a frame,
the frame is padded and closed the same way, and the words that follow, up to
the next header 0, are discarded. A padded frame is sent, so it adds 1 to
``CNT_FRAMES``, and it adds 1 to ``CNT_TRUNCATED`` because of its end-of-event
word, although its header 1 keeps the flags it had.

Trigger primitives
------------------

The continuous build sends trigger primitives on a second 32-bit link,
``o_tp_data``. Every bunch clock it carries one word with the energy sums of
four trigger cells for one bunch, a fixed latency ``L`` after that bunch. The
energy of a hit is the time over threshold (TOT) of its discriminator pulse,
measured in core cycles, so the feature needs no analog pin of its own. The
train build has no trigger primitives.

``gr_tp`` in the core domain measures the pulses, adds them into per-bunch
cell sums and compresses each bunch's sums once it can no longer change.
``gr_tplink`` in the bunch domain sends them. The two meet in a 64-entry
result array in ``gr_xdom`` (see ``doc/crossings.rst``).

Link words
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Content
   * - 31
     - error
     - the word's sums are incomplete or missing
   * - 30:28
     - bcid
     - ``BCID[2:0]`` of the bunch the word describes
   * - 27:21
     - sum3
     - compressed sum of cell 3
   * - 20:14
     - sum2
     - compressed sum of cell 2
   * - 13:7
     - sum1
     - compressed sum of cell 1
   * - 6:0
     - sum0
     - compressed sum of cell 0

The word that describes bunch ``b`` is on ``o_tp_data`` from the rising
bunch edge that starts bunch ``b + L`` to the next one. Bunch ``b`` is the
bunch clock period from its starting rising edge to the next, as for the
discriminator samples, and its BCID is the one a column captured in bunch
``b`` carries. A *data word* has the error bit clear, or set when a closure
of bunch ``b`` was lost. An *error word* describes bunch ``b`` with the error
bit set and every sum field 0. The *idle word* ``0x8FFF_FFFF`` describes no
bunch. Its sum fields hold exponent 15, which no compressed sum reaches, so
no data or error word can equal it.

The link sends the idle word while ``TP_CTRL.ENABLE`` is clear, while the
bunch domain is in reset, and after each start until the latency is filled.
The link starts in the first bunch ``t0`` after its reset ends (``i_rst_n``
or a bunch soft reset) with ``ENABLE`` set, or in the first bunch in which a
set ``ENABLE`` is in force. It sends the idle word in bunches ``t0`` to
``t0 + L + 1`` and the word of bunch ``t - L`` in every bunch ``t`` from
``t0 + L + 2`` on, so the first bunch it describes is ``t0 + 2``.

In bunch ``t`` the link reads array entry ``(t - L) mod 64``. If the
entry's 9-bit tag equals ``(t - L) mod 512`` it sends the entry as a data
word. Otherwise it sends an error word for bunch ``t - L`` and adds one to
``CNT_TP_MISSING``.

Latency
~~~~~~~

``L`` is ``TP_CTRL.LATENCY`` clamped to 38 to 63 bunches (``F + 3`` to 63,
with the finalization age ``F`` = 35 below), so the smallest latency is
0.95 µs. ``TP_CTRL`` is a shadow register, so a new ``L`` or ``ENABLE``
takes effect at a phase boundary, in the first bunch in which the shadows
hold it (see `Shadow registers and phase boundaries`_), and acts at once.
For a RESYNC whose command is sampled at the edge that starts bunch ``k``,
the word sent in bunch ``k + 2`` already follows the new ``TP_CTRL``.
A change of ``L`` never sends a bunch twice:

* When ``L`` grows by ``d``, the next ``d`` bunches would describe bunches
  already sent. The link sends an error word for each of them instead and
  does not count it in ``CNT_TP_MISSING``.
* When ``L`` shrinks by ``d``, the ``d`` bunches between the last one sent
  and bunch ``t - L`` are never described.

The link keeps the last bunch it has described. A bunch ``t - L`` that is
not later than that one gets an error word, which is not counted. A change
of ``L`` together with a change of ``ENABLE`` from clear to set is a start
and follows the start rule above.

Pulses and energies
~~~~~~~~~~~~~~~~~~~

Each ``i_disc`` bit also enters the core domain through a two-flop
synchronizer. A pulse's leading edge is tagged with the bunch in which it
arrives. An edge that arrives within one core period (2.604 ns at 384 MHz)
before or after a rising bunch edge, the *tagging window*, can be tagged
with either of the two bunches that meet at that edge. The core edge that
first sees a leading edge also takes the bunch count, and it comes up to
one core period after the edge, so an edge just before the bunch edge can
meet the new count. The count's Gray register changes at the bunch edge,
and its path into the core's synchronizer is bounded to one core period,
clock-to-output included (see Timing constraints in ``doc/crossings.rst``),
so an edge just after the bunch edge can still meet the old count. A
synchronizer flop that samples the count while it changes settles to the
old or the new count, because only one bit of the Gray code changes, so no
third bunch can occur.

The TOT of a pulse is the number of core clock edges that sample it high,
saturating at 255 (664 ns). A pulse closes when it falls or at its 255th
high sample, whichever comes first. After a saturated closure the channel
waits for the pulse to fall before it can start another one, so one pulse
gives one closure. A channel that is high when the core domain leaves reset
also waits for a fall.

At its closure a pulse's energy is ``max(TOT - OFFSET[ch], 0)``, with an
8-bit offset per channel. The closure is dropped when its energy is 0, when
the channel's ``TP_EN`` bit is clear, or when the channel is masked in
``CH_MASK`` or ``AUTOMASK``. The masks reach the core as synchronized
levels, one per bit, so a mask change is in force for closures made three
bunch clocks after the shadow or the automatic mask changes, and either
value can apply in between.

A kept closure enters its channel's two-deep holding queue as its bunch and
energy. A closure that finds two closures already queued is lost. It adds
one to ``CNT_TP_LOST`` and sets the error bit of its own bunch's word.

Cell sums
~~~~~~~~~

``TP_CELL[ch]`` maps each channel to one of four cells. Each cell takes one
queued closure per core cycle, round robin over its channels in channel
order, and adds its energy into the cell's sum for the closure's bunch. A
sum saturates at 16,383. A cell of ``N`` channels therefore serves each of
its channels at least once every ``N`` core cycles, and a closure is lost
only when its channel closes three times within about that period (16 core
cycles with the default map, in which channels ``16c`` to ``16c + 15`` form
cell ``c``). A burst of one closure from every channel, with the default map,
drains in 16 core cycles and loses nothing.

A bunch's sums are finalized ``F`` = 35 bunches after it, when the core's
copy of the bunch count reaches the bunch's tag plus ``F``. ``F`` covers the
tag quantization, the longest TOT, a cell's round-robin wait with every
channel mapped to it and the synchronizers (about 336 core cycles), so no
closure arrives after its bunch is finalized. Finalization happens every
bunch, whatever the bunch domain does. Each sum below its cell's threshold
``TP_THR[c]`` is set to 0, each is compressed to 7 bits, and the bunch's
entry ``{tag, error, sum3, sum2, sum1, sum0}`` is written into array entry
``tag mod 64``.

Compression
~~~~~~~~~~~

A 14-bit sum ``v`` is compressed to a 4-bit exponent ``e`` and a 3-bit
mantissa ``m``, written as the code ``{e, m}`` (``8 e + m``). Below 8 the code is
``v`` itself (``e`` = 0). From 8 on, with ``p`` the position of the leading
one of ``v`` (3 to 13), ``e = p - 2`` and ``m`` is the three bits below the
leading one, truncated. A code decodes to ``m`` for ``e`` = 0 and to
``(8 + m) * 2^(e - 1)`` otherwise. Sums below 16 are exact.

.. list-table::
   :header-rows: 1

   * - Sum
     - e
     - m
     - Code
     - Decodes to
   * - 0
     - 0
     - 0
     - 0x00
     - 0
   * - 7
     - 0
     - 7
     - 0x07
     - 7
   * - 8
     - 1
     - 0
     - 0x08
     - 8
   * - 15
     - 1
     - 7
     - 0x0F
     - 15
   * - 16
     - 2
     - 0
     - 0x10
     - 16
   * - 17
     - 2
     - 0
     - 0x10
     - 16
   * - 31
     - 2
     - 7
     - 0x17
     - 30
   * - 32
     - 3
     - 0
     - 0x18
     - 32
   * - 1,023
     - 7
     - 7
     - 0x3F
     - 960
   * - 1,024
     - 8
     - 0
     - 0x40
     - 1,024
   * - 8,191
     - 10
     - 7
     - 0x57
     - 7,680
   * - 8,192
     - 11
     - 0
     - 0x58
     - 8,192
   * - 16,383
     - 11
     - 7
     - 0x5F
     - 15,360

The largest code is 0x5F (exponent 11), so codes with exponent 12 to 15
never occur.

Settings
~~~~~~~~

The channel offsets, the cell map, the ``TP_EN`` bits and the cell
thresholds are held in ``gr_tp`` and reached through indirect target 3
(see `Indirect window`_). They are reset only by ``i_rst_n``. A setting
written through the window is in force from the next bunch in the core.
Write them with ``TP_CTRL.ENABLE`` clear, because a write while the link
runs can mix old and new settings in the words of a few bunches.

Resets and the tag check
~~~~~~~~~~~~~~~~~~~~~~~~

The bunch count that tags the pulses runs in the bunch domain, is reset
only by ``i_rst_n`` and keeps running through both soft resets.

A core soft reset clears the holding queues, the sums and the TOT counters
of ``gr_tp``. Afterwards ``gr_tp`` writes entries only for bunches that
start after its reset ends. The bunches whose finalization falls between
the start of the reset and that point keep their old entries, so the link
sends error words for them and counts them in ``CNT_TP_MISSING``. These are
the bunches from about ``F`` bunches before the request reaches the core to
the end of the handshake. No data word carries part of a bunch.

A bunch soft reset clears ``gr_tplink`` and its BCID history, and the link
sends the idle word until it has started again. The core keeps finalizing
and writing the array meanwhile, so no entry is missed and the array is left
out of the crossing clear of the handshake.

No stale entry can pass the tag check. While the core runs it writes every
entry once every 64 bunches with its bunch's 9-bit tag, and the link reads
an entry at most 63 bunches after its bunch, so an entry that was not
rewritten holds a tag 64 or more bunches older. A core soft reset suspends
the writes for less than ``F`` + 20 bunches, far from the 512 bunches after
which a tag would repeat. After ``i_rst_n`` the link describes bunch
``t0 + 2`` first, which starts after the core domain has left reset, so
every entry it reads has been written since.

Fine time stamps
----------------

The continuous build can stamp each hit with the time of its
discriminator's leading edge, measured against the rising edge of its bunch
by an interpolator in the analog half. The interpolator holds a DLL locked to
the core clock with 32 taps per period, so one stamp unit is 1/32 of a core
period (81.4 ps). It has 65 registers: one per channel, latched by the
leading edge of the channel's discriminator, and a reference register
(register 64), latched by the rising edge of the bunch clock. ``gr_fine``
reads every register, turns it into a time, places each hit in its bunch
and keeps the stamps of every column until the column is converted. When
``FINE_CTRL.TIME_SRC`` is 1 for an event, the time field of its channel
words carries the stamp instead of the Wilkinson time code, and the time run
is skipped. The train build keeps the Wilkinson time and has no interpolator
port.

Interpolator pins and timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycle ``N`` is the core clock period that starts at rising core edge ``N``.
``gr_fine`` counts the cycles and drives the count to the interpolator in
two copies, both 9-bit Gray codes of ``N mod 512``. ``o_fine_count_rise``
takes the code of cycle ``N`` at rising edge ``N``. ``o_fine_count_fall``
takes the same code at the falling edge in the middle of cycle ``N``, so it
lags the rise count by half a period. A register latches both copies as they
stand at its edge. Because each copy changes one bit at a time, a latch that
meets a change takes the old or the new code.

``gr_fine`` reads one register per cycle. It drives ``o_fine_sel`` with the
register during cycle ``k`` and samples ``i_fine_taps``,
``i_fine_coarse_rise`` and ``i_fine_coarse_fall`` at edge ``k + 1``. During
cycle ``k + 1`` it drives ``o_fine_clear`` high with ``o_fine_clear_sel``
set to that register, while ``o_fine_sel`` already selects the next one.
A register that is selected is therefore always sampled before it is
cleared, and reads and clears follow each other at one per cycle.
``o_fine_clear`` is low in a cycle that follows a cycle with no select.

.. list-table:: Interpolator timing that the block relies on
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Reference
   * - select to data: taps and both counts of the selected register valid
     - at most 1.8 ns
     - after the rising edge that starts the select cycle
   * - data hold after the select changes
     - at least 0.15 ns
     - after the next rising edge
   * - latch to ready high
     - 0.2 ns to 1.0 ns
     - after the register's edge
   * - latched data stable
     - from ready high until the clear
     - ---
   * - clear to ready low
     - at most 1.0 ns
     - after the rising edge that starts the clear cycle
   * - edges ignored while a register is cleared
     - the whole clear cycle
     - from the rising edge that starts it to the next
   * - clear to next latch: an edge is latched if it arrives
     - at least 0.3 ns after the clear cycle ends
     - the rising edge that ends the clear cycle
   * - edges ignored while a register is full
     - from its latch until its clear
     - ---
   * - skew of tap 0 against the count registers
     - within ±6 units
     - ---
   * - skew of the reference register against the bunch clock at the
       discriminator flops
     - within ±24 units
     - ---
   * - DLL taps
     - 32 per core period, equal within 1 unit
     - ---

An edge that arrives while its register is full, or during its clear, or
less than 0.3 ns after the clear, is not latched and gets no stamp.

Tap pattern
~~~~~~~~~~~

Tap ``k`` (``i_fine_taps[k]``) is the core clock delayed by ``k/32`` of a
period. A register latched ``p`` units after a rising core edge, as the DLL
sees it (``p`` from 0 to 31), holds tap ``k`` = 1 when ``(p - k) mod 32`` is
below 16, with a clock of 50 % duty cycle. The taps ``p - 15`` to ``p`` are
therefore 1 and the taps ``p + 1`` to ``p + 16`` are 0, indices modulo 32.

.. list-table:: Examples of clean patterns
   :header-rows: 1

   * - Phase ``p``
     - ``i_fine_taps`` (bit 31 on the left)
   * - 0
     - ``1111_1111_1111_1110_0000_0000_0000_0001``
   * - 1
     - ``1111_1111_1111_1100_0000_0000_0000_0011``
   * - 15
     - ``0000_0000_0000_0000_1111_1111_1111_1111``
   * - 16
     - ``0000_0000_0000_0001_1111_1111_1111_1110``
   * - 31
     - ``1111_1111_1111_1111_0000_0000_0000_0000``

A bubble is a single tap that differs from both its neighbours. ``gr_fine``
decodes the phase as follows, with every index modulo 32:

#. Filter each tap with its two neighbours: ``f[k]`` is the majority of
   taps ``k - 1``, ``k`` and ``k + 1``.
#. The pattern is valid when ``f`` has exactly one ``k`` with ``f[k]`` = 1
   and ``f[k + 1]`` = 0, and between 12 and 20 of the 32 ``f[k]`` are 1.
#. The phase is that ``k``.

A clean pattern gives its own ``p``. A pattern with at most one bubble next
to each of its two transitions gives a phase within one unit of the ideal
one. Any other pattern has no valid transition: the read is discarded, the
register is cleared as usual and ``CNT_FINE_BAD_TAPS`` counts it. The hit
then gets no stamp, and a discarded reference leaves its bunch without a
reference edge.

Hit times
~~~~~~~~~

The phase chooses the copy of the count that was not changing when the
register latched. Each band of the table below lies at least 8 units from
the change of its copy, and a bubble and the tap mismatch can each move the
phase by one unit, so the skew of tap 0 against the count registers must
stay within ±6 units.

.. list-table::
   :header-rows: 1

   * - Phase
     - Count ``c`` (binary, modulo 512)
   * - 8 to 23
     - the rise count
   * - 24 to 31
     - the fall count
   * - 0 to 7
     - the fall count plus 1

``gr_fine`` extends ``c`` against its own cycle number. The read age, the
number of cycles from the latch to the extension, is at most 480, well below
the 512 at which a 9-bit count would alias, because every register is read
within about 75 cycles of its edge in the worst burst. An assertion checks
the age. The time of the register is then ``T = 32 N + p``, where ``N`` is
the extended cycle number and ``p`` the phase, on an 11-bit cycle scale.
Only differences of times are used, so the scale's origin never shows.

Reading order
~~~~~~~~~~~~~

Each ready line passes through a two-flop synchronizer. In every cycle
``gr_fine`` selects the reference register when its synchronized ready line
is high and it is out of hold-off. Otherwise it selects the first hit
register at or after a round-robin pointer whose synchronized ready line is
high and which is out of hold-off, and moves the pointer past it. A register
selected in cycle ``k`` is in hold-off, and is not selected again, before
cycle ``k + 5``. The hold-off covers the clear, the clear-to-ready time and
the synchronizer. From then on a high ready line means a new edge. The line is never required to be seen low,
because a new edge can follow a clear by less than a core period.

Hit registers are read only while the hit queue inside ``gr_fine`` has room.
The queue fills only while stamps wait for the store port (see `Stamp
store`_) or hits wait for their bunches, so a burst of one edge on every
channel in one bunch, outside the guard, is read within about 75 cycles: 64
hit reads, about seven reference reads and the synchronizers.

Bunches
~~~~~~~

``gr_fine`` keeps a copy of the 9-bit bunch count, which steps two to three
cycles after each rising bunch edge. A reference edge with time ``T_ref`` is
paired with bunch ``s`` when the copy first showed ``s`` in a cycle ``N_s``
with ``0 <= 32 N_s - T_ref < 288``. A reference with no such bunch is
dropped, and a bunch with no paired reference takes no stamp. ``gr_colmgr``
sends each bunch's count and column (or none, when the bunch was blind or no
column was opened) through a small FIFO, and ``gr_fine`` keeps the last 32
bunches as ``{count, T_ref, column}``. A bunch is *known* when both its
reference edge and its column message have arrived.

A hit with time ``T`` belongs to bunch ``n`` when
``T_ref(n) <= T < T_ref(n + 1)``. The reference register and the
discriminator flops of ``gr_trig`` see the bunch edge at slightly different
times, so ``gr_trig`` can give a hit close to an edge to either bunch. A hit
with ``T_ref(n + 1) - 32 <= T < T_ref(n + 1) + 32`` is therefore written for
both bunch ``n`` and bunch ``n + 1``. The guard of 32 units (one core
period) covers the skew of the reference register and the setup window of
the flops. The stamp for a bunch ``b`` is ``T - T_ref(b)``. It lies between
-32 and 339 units at 40 MHz (a bunch is 307.2 units) and is held as 12-bit
two's complement.

A hit is placed once a reference edge later than ``T + 32`` has been read,
or once 24 cycles have passed since its latch, whichever comes first, so
every bunch it can belong to is known if it ever will be. The rule is then
applied to the bunches whose reference edge has been paired, in these
steps:

#. The main bunch ``m`` is the latest bunch (by bunch count) with a
   reference edge ``T_ref(m) <= T``, among the 32 bunches up to the copy of
   the bunch count when the hit is placed. Without one the hit finds no
   bunch.
#. Bunch ``m - 1`` is a candidate when ``T < T_ref(m) + 32`` and it has a
   reference edge. Bunch ``m + 1`` is a candidate when it has a reference
   edge and ``T >= T_ref(m + 1) - 32``. Bunch ``m`` is always a candidate.
#. A candidate is *in range* when its column message has arrived and its
   stamp lies between -32 and 339.
#. Every candidate in range whose message carries a column takes the
   stamp. A candidate in range whose message carries no column (a blind
   bunch, or no column opened) takes nothing.
#. A hit with no candidate in range is counted in ``CNT_FINE_NO_BUNCH``. A
   hit with a candidate in range is never counted, even when that
   candidate has no column.

With every reference present this gives the rule above. When the reference of
bunch ``n + 1`` is missing, bunch ``n`` is the main bunch of the hits that
follow its edge, so it takes the hits of bunch ``n + 1`` up to a stamp of
339, and the later hits of bunch ``n + 1`` are counted. Bunch ``n + 2`` then
takes no hit before its own edge, because only the bunch after the main
bunch is a candidate, and those hits are counted as well. A bunch whose
reference is missing takes no stamp.

Stamp store
~~~~~~~~~~~

The stamps are kept per column and channel (2,048 entries), each with a
valid bit, and each column has an owner, the bunch whose column message
assigned it. The column message clears the 64 valid bits of its column and
makes its bunch the owner before any stamp of that bunch is written. A stamp
is written only into a column that its bunch still owns, and only into a
channel whose valid bit is clear, so the first stamp of a channel in a
bunch stays. A late stamp for an erased or released column that has been
opened again is dropped.

Placed stamps wait in an eight-entry write queue. The store has one port,
shared by the writes and by the conversion drain, which reads one entry per
channel. When both want the port in one cycle they take turns, and the
drain stalls for the cycles it loses. Hit reads pause only while the queues
are full. In the worst case, an edge on every channel inside the guard (128
writes) while drains run back to back, the last stamp is written below
about 320 cycles after its edge.

The port carries one write per cycle while no drain runs, and one in every
second cycle while drains run back to back, which is 4.8 writes per bunch
clock at 384 MHz against 40 MHz. A hit takes one write, or two inside the
guard. Averaged over 32 bunches, the load must stay below 4.8 writes per
bunch clock, so a burst on every channel in 15 % of the bunches (about 10
hits per bunch clock) is beyond it. Beyond the limit the hit registers stay
full and lose their edges, hits placed 32 or more bunches after their main
bunch find no bunch and are counted in ``CNT_FINE_NO_BUNCH``, and completion
runs at most 48 bunches behind the bunch count (see `Completion`_).

Completion
~~~~~~~~~~

In interpolator mode a column is drained only after its bunch is complete,
so that every stamp of the bunch has been written or counted as lost. Bunch
``n`` is complete once the reference edge of bunch ``n + 2`` has been read
(or the copy of the bunch count has reached ``n + 4``, when that reference
is missing), every hit register whose synchronized ready line was high at
that point, or which was in hold-off, has been read, and every stamp placed
from those reads has left the write queue. A column whose owner is unknown
(after a core soft reset) is complete at once. In quiet conditions a bunch
is complete about one and a half bunch clocks after it ends. A conversion
with latency 1 and a short charge run can reach its drain earlier, and then
waits with its results in the capture banks.

Beyond the load limit, bunch ``n`` is complete at the latest once the copy
of the bunch count has reached ``n + 48``, bunch ``n - 1`` is complete and
every stamp placed before that has left the write queue, whatever its hit
registers still hold. Its hits that are placed later find it outside the 32
bunches of the lookup, so they are counted in ``CNT_FINE_NO_BUNCH`` and are
never written into a completed column.

Time field
~~~~~~~~~~

``TIME_SRC`` is a *config* register, so each event is converted with the
time source in force when it was accepted, and header 0 bit 27 gives it.

.. list-table:: Time field of a channel word (bits 11:0)
   :header-rows: 1

   * - ``TIME_SRC``
     - Channel
     - Time field
   * - 0
     - any
     - Wilkinson time code at 12-bit weight
   * - 1
     - hit bit set and a stamp stored for the channel in the column
     - the stamp, 12-bit two's complement, -32 to 339
   * - 1
     - hit bit clear, or no stamp stored
     - 0x800

No stamp takes the value 0x800 (-2,048). A hit channel with time 0x800 adds
one to ``CNT_FINE_NO_STAMP`` and sets ``no_stamp`` (header 1 bit 19) on its
event.

Conversion in interpolator mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a column whose CONFIG entry selects the interpolator, ``gr_wilk`` runs
the charge run only. ``o_rd_time`` is 0 during it, ``o_rd_col_en`` falls and
``o_rd_time`` rises at the edge where the charge run ends, and the time
fields come from the store as in `Time field`_. A comparator fault of the
charge run sets its flags as before. A column then takes at most
``RAMP_RESET + RAMP_SETTLE + 2^R + 2 + 2C + 3`` core cycles, where the
second ``C`` is the most the port turns can add to the drain of ``C``
channels. When the column's bunch is completed only after the charge run
ends, the column takes longer by the cycles from the end of the charge run
to the rise of its ``o_col_done`` bit, plus three cycles for the first
stamp read to be granted and answered.
At the top the first column of an event takes one cycle more for its EVENT
entry, as with the Wilkinson time.

.. list-table:: Interpolator mode, default ramp counts, 64 channels, every comparator at full scale
   :header-rows: 1

   * - R
     - Cycles per column (at most, without the completion wait)
     - Time per column
   * - 8
     - 469
     - 1.22 µs
   * - 9
     - 725
     - 1.89 µs
   * - 10
     - 1,237
     - 3.22 µs
   * - 11
     - 2,261
     - 5.89 µs
   * - 12
     - 4,309
     - 11.22 µs

Lock
~~~~

``i_fine_lock`` passes through a two-flop synchronizer, so the
synchronized lock follows the pin at the second or third rising core edge.
Each fall of the synchronized lock adds one to ``CNT_FINE_LOCK_LOSS``. The
lock being low after ``i_rst_n`` is not counted. A lock pulse shorter than
two core periods may be missed.

Cycle ``F`` below is the first cycle in which the synchronized lock is low.
A register selected in cycle ``F`` or earlier is read as usual, and its hit
is placed and written even when that happens after ``F``. Every register
selected from cycle ``F + 1`` on is read and discarded, references included,
until the discard pass below has ended. An edge latched after the fall of
``i_fine_lock`` is therefore never stamped, because its synchronized ready
line rises in cycle ``F`` at the earliest, and one latched before it may be.
Bunches whose reference edge is discarded take no stamp, so their hit
channels are sent with time 0x800, counted in ``CNT_FINE_NO_STAMP``, and
their events carry ``no_stamp``.

When the lock returns, a discard pass takes every register whose taps may
have been latched before it. Cycle ``L`` below is the first cycle in which
the synchronized lock is high. Every register selected up to cycle
``L + 4`` is discarded, and so is the next read of a register when

* its synchronized ready line is high in cycle ``L``,
* it is in hold-off in cycle ``L`` and its synchronized ready line is high
  in the first cycle after its hold-off, or
* its synchronized ready line is high out of hold-off in cycle ``L + 1``,
  ``L + 2`` or ``L + 3``.

The three cycles after ``L`` cover the synchronizer and the latch-to-ready
time of an edge latched just before the lock rose. Relative to the rise of
``i_fine_lock``, the edges are treated as follows.

.. list-table::
   :header-rows: 1

   * - Edge latched
     - Read
   * - before the rise
     - discarded
   * - from the rise to the sixth rising core edge after it
     - discarded or stamped
   * - after the sixth rising core edge after the rise
     - stamped as usual

``STATUS.FINE_LOCK`` is high while the synchronized lock is high and no
discard pass is running, from cycle ``L + 5`` at the earliest, as seen in
the bunch domain through a level synchronizer (within four bunch clocks).

Resets
~~~~~~

A core soft reset clears ``gr_fine``: the history, the queues, the valid
bits and the owners, so every column is complete and holds no stamp. Columns
of bunches before the reset that are converted after it (their accepts were
queued in the bunch domain) therefore send 0x800 for their hit channels,
counted and flagged. The cycle count restarts from 0. Both copies of the
count read 0 while ``gr_fine`` is held in reset, the fall copy from half a
cycle before the rise copy. The synchronizers restart low, so with ``i_fine_lock`` high the synchronized lock rises at the
second rising edge after the reset ends, and the discard pass of `Lock`_
runs from there. It discards every edge latched before the reset ended,
because its latched counts may be too old to extend.

A bunch soft reset stops the column messages from the request to the end of
the handshake, and the FIFO is cleared inside it. Hits in those bunches
find no bunch and are counted in ``CNT_FINE_NO_BUNCH``. Their columns are
freed by the handshake anyway. ``gr_fine`` keeps running.

``i_rst_n`` resets both, and ``o_fine_sel``, ``o_fine_clear_sel``,
``o_fine_clear`` and both counts are 0 while the core is in reset. The
registers that were ready then are read and discarded as after a core soft
reset.

Counters
~~~~~~~~

The four ``CNT_FINE_*`` counters count in the core and reach ``gr_cfg``
through the count crossing, each at most one count per core cycle, like the
column fault counts. A count reaches the register within eight bunch
clocks, counts close together are never merged, a soft reset never adds or
drops a count, and ``i_rst_n`` clears them. ``CNT_FINE_NO_STAMP`` is counted
by the conversion drain, one per hit channel of a converted column (not
masked in ``CH_MASK``), a channel later suppressed or truncated included.
The other three are counted by ``gr_fine`` whatever ``TIME_SRC`` is.

Automatic gain selection
------------------------

Every cell of the analog memory holds a high-gain and a low-gain charge
sample. In the EXTERNAL mode the analog half chooses the gain at capture,
reports it on ``i_gain`` and puts only the chosen sample on the comparator,
as described under `Conversion pins`_. In the three dual modes (AUTO, HIGH
and LOW) both samples are converted in the same charge run, against the same
ramp, and the gain of each channel of each converted column is picked in the
drain. The frame, the train map and the chain record keep their sizes. A
kept channel still has one word, and its gain bit names the gain of its
charge code. Both builds have the feature.

Modes
~~~~~

``GAIN_CTRL`` holds the mode and the switch level ``SWITCH``. It is a
*config* register, so every event is converted with the mode and level in
force when it was accepted, and the first CONFIG entry after every soft reset
repeats them with the other core settings (see `Clocks and resets`_).

.. list-table::
   :header-rows: 1

   * - ``MODE``
     - Name
     - Comparators of the charge run
     - Gain of a channel
   * - 0
     - EXTERNAL
     - ``i_cmp`` only, the sample the analog half chose
     - the ``i_gain`` bit captured with the column
   * - 1
     - AUTO
     - ``i_cmp`` high gain, ``i_cmp_low`` low gain
     - low when the high-gain comparator timed out or its code is at least
       ``SWITCH``, high otherwise
   * - 2
     - HIGH
     - both
     - high
   * - 3
     - LOW
     - both
     - low

``SWITCH`` is at 12-bit weight and is compared with the high-gain code after
scaling (shifted left by ``12 - R``) and before pedestal subtraction. A
timed-out high-gain comparator has the full-scale code ``(2^R - 1) << (12 -
R)``, so with ``SWITCH`` at or below it the timeout alone already picks the
low gain. A stuck high-gain comparator has code 0 and is picked high in AUTO
unless ``SWITCH`` is 0, which picks the low gain for every channel. The rule
applies to every converted channel, hit or not. In the dual modes ``i_gain``
is ignored for the conversion, although ``gr_colmgr`` still captures it.

Dual conversion pins
~~~~~~~~~~~~~~~~~~~~

``o_rd_dual`` tells the analog half which samples to put on the
comparators. It is registered and changes only on the edge where
``o_ramp_reset`` rises, like ``o_ramp_range``. While it is 1, ``i_cmp``
compares the high-gain sample and ``i_cmp_low`` the low-gain sample of the
column on ``o_rd_col`` against the same ramp, at the slope that
``o_ramp_range`` selects. While it is 0, the analog half puts its chosen
sample (or the time, while ``o_rd_time`` is 1) on ``i_cmp`` as before, and
``i_cmp_low`` may take any value.

.. list-table:: Value of ``o_rd_dual``
   :header-rows: 1

   * - Condition
     - Value
   * - after ``i_rst_n``, before the first column
     - 0
   * - charge run of a column whose CONFIG entry selects AUTO, HIGH or LOW
     - 1
   * - charge run of a column in EXTERNAL, and every time run
     - 0
   * - between columns, through an abort and through a core soft reset
     - the value of the last run started

In interpolator mode a column has a charge run only, so ``o_rd_dual`` stays
1 after a dual column until the next run starts.

``i_cmp_low`` is asynchronous and has the timing of ``i_cmp`` in
`Conversion pins`_, for the low-gain sample: with a stored low-gain value
``v`` it rises ``(v + d)`` core periods after the ramp starts, with its own
sub-cycle delay ``0 <= d < 1``, and falls during the next ``o_ramp_reset``.
Its captured code satisfies ``|c - v| <= 1`` for ``0 <= v <= 2^R - 2``. It
passes through its own two-flop synchronizer. ``gr_wilk`` ignores
``i_cmp_low`` whenever ``o_rd_dual`` is 0, and so in every time run, and
outside the charge run of a dual column, where ``o_rd_dual`` can stay 1.

A dual charge run ends when both comparators of every enabled channel have
fired, or when the counter reaches ``2^R - 1``. A comparator that never
fired gets the full-scale code and a timeout, and one already high in the
first synchronized sample after the ramp starts gets code 0 and is stuck,
each gain on its own. The time run is unchanged. The worst-case column time
is therefore the same as in EXTERNAL, and the formulas and figures of
`Conversion time`_ and `Conversion in interpolator mode`_ hold in every
mode: the pick is made in the existing drain stage and adds no cycle.

Flags and the drained channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel's charge code and gain bit in the frame and in the train map are
the picked gain and its code. In the dual modes the flags of the charge run
are taken as follows, and the time run adds its own as before.

.. list-table::
   :header-rows: 1

   * - Flag
     - EXTERNAL
     - AUTO, HIGH, LOW
   * - ``conv_timeout``
     - the comparator of the charge or the time run timed out
     - the picked gain's comparator timed out, or the time run's did
   * - ``conv_stuck``
     - the comparator of the charge or the time run was stuck
     - either comparator of the charge run was stuck, or the time run's was

In AUTO a high-gain timeout is therefore the normal switch to the low gain
and not a fault. A channel with both comparators timed out is picked low
and flagged. ``CNT_CONV_TIMEOUT``, ``CNT_CONV_STUCK`` and the core counters
of the indirect window count these flags.

``CNT_GAIN_LOW`` counts the converted channels (not masked in ``CH_MASK``)
for which AUTO picked the low gain, hit or not, before suppression and
truncation. HIGH and LOW add nothing. The count is made in the drain and
reaches ``gr_cfg`` through the count crossing like the ``CNT_FINE_*``
counts, at most one count per core cycle: it reaches the register within
eight bunch clocks, counts close together are never merged, a soft reset
never adds or drops a count already made, and ``i_rst_n`` clears it. A
column cut by a core soft reset keeps the counts of the channels it had
already drained.

Mode fields
~~~~~~~~~~~

Bits 27:26 of every column word of the continuous frame and bits 15:14 of
every time and charge word of the chain record carry the ``MODE`` of the
event or train. They read 0 in EXTERNAL, as before the feature. The header
words of the frame and of the chain record have no spare bit, and the mode
matters only where channel codes are sent, so an empty event or a record
without a map does not carry it.

Pedestals and statistics
~~~~~~~~~~~~~~~~~~~~~~~~

``gr_ped`` takes the picked gain as ``g`` in `Pedestal subtraction and
suppression`_. The pedestal entry, the threshold, the subtraction and
suppression enables and the ``ped_stale`` check are all those of the picked
gain.

A statistics run takes its samples by the mode of each column's CONFIG
entry:

* in EXTERNAL, the charge code of each enabled channel whose gain bit equals
  the run's gain, as before;
* in AUTO, HIGH and LOW, the code of the run's gain from every enabled
  channel, whichever gain was picked, so a low-gain pedestal can be measured
  in AUTO, where pedestal events pick the high gain.

A CONFIG entry that changes ``MODE`` aborts a statistics run in the same way
as a resolution change, with ``aborted`` and bit 9 of the statistics status
set. Any change of ``MODE`` aborts it, between two dual modes as well, and a
CONFIG entry that repeats the mode does not. Only the CONFIG entries that
reach the core count, so a change that is undone at the next boundary while
its entry is still queued and replaced does not abort the run. Bit 9, like
bit 3, clears when the next run starts. A pedestal measured in EXTERNAL
does not hold in the dual modes, and the reverse, because the two measure
through different comparator paths. Measure the pedestals again after you
change between EXTERNAL and a dual mode. The entry's ``res_tag`` does not
record the mode, so ``ped_stale`` does not show such a mismatch.

Resets
~~~~~~

``GAIN_CTRL`` and ``CNT_GAIN_LOW`` are in ``gr_cfg`` and are reset only by
``i_rst_n``, to MODE 0 (EXTERNAL), ``SWITCH`` 0xF00 and a count of 0. A
bunch soft reset changes nothing of the feature. A core soft reset aborts
the conversion and clears both capture banks with their flags, aborts a
statistics run as before and keeps ``o_rd_dual``. The first CONFIG entry
after either soft reset repeats the mode and level of the last CONFIG entry
sent to the core, so the events queued before it and the first event after
it are converted in that mode. ``gr_ped`` takes the mode as EXTERNAL from the
end of a core soft reset until that CONFIG entry passes, so a statistics run
started in between is aborted by it when the repeated mode is a dual one.

Train build
-----------

The train build follows the DAQ handshake of the SPIROC digital part
(Section IV). A train is acquired while ``i_start_acq`` is high, converted
after the fall of ``i_start_conv_n``, and read out over the chain when the
token arrives on ``i_start_readout``. ``i_start_acq``, ``i_start_conv_n`` and
``i_start_readout`` are sampled on the rising bunch edge like the fast
command, and an edge is the change between two samples.

Train phases
~~~~~~~~~~~~

``gr_fcmd`` runs the train sequencer. Its phase reads in
``STATUS.TRAIN_PHASE`` (1 outside IDLE and DONE).

.. list-table::
   :header-rows: 1

   * - Phase
     - Entered on
     - Left on
   * - IDLE
     - ``i_rst_n``
     - rise of ``i_start_acq``
   * - ACQUISITION
     - rise of ``i_start_acq`` in IDLE or DONE
     - fall of ``i_start_conv_n`` once ``i_start_acq`` is low
   * - CONVERSION
     - fall of ``i_start_conv_n``
     - end of the train event reported by the core, or a soft reset
   * - CONVERTED
     - end of the train event, or a soft reset in CONVERSION or CONVERTED
       (the map is then lost)
     - the token
   * - READOUT
     - the token in CONVERTED
     - this chip's ``o_end_readout``
   * - DONE
     - ``o_end_readout`` in READOUT
     - rise of ``i_start_acq``

An edge acts together with the fast command of its bunch, in the phase that
the previous bunch left. The core's end of the train event, a completed soft
reset and the token act in the bunch clock in which they arrive.
``CTRL.RUN`` has no effect in the train build.

The rise of ``i_start_acq`` is a phase boundary (see `Shadow registers and
phase boundaries`_). ``FE_SETTLE`` bunches after it acquisition starts with
BCID 0 and wrap count 0, and it lasts until the fall of ``i_start_acq``. With
``FE_SETTLE`` 0 the bunch of the rise is the first one acquired.
Columns are opened only while acquiring. The BCID counts every bunch and
wraps at 4,096, and the 4-bit wrap count counts those wraps modulo 16. In the
train build BC0, RESYNC and ACCEPT change nothing, ECR sets the train number
to 0, and CAL_PULSE works as in the continuous build.

The train number is 0 for the first train after ``i_rst_n`` or an ECR and
counts every fall of ``i_start_conv_n`` that starts a conversion. A train
takes its number at that fall and keeps it. ``EVENT_COUNT`` bits 13:0 then
show the number of the next train, and bits 23:14 read 0. The number wraps at
16,384. An ECR in the bunch of the fall acts after it, so that train keeps
its number and the next one is 0.

Every handshake edge that arrives in another phase than the table gives is
ignored and counted in ``CNT_WRONG_PHASE``: a rise of ``i_start_acq`` outside
IDLE and DONE, a fall of ``i_start_acq`` outside ACQUISITION or after the one
that ended acquisition, and a fall of ``i_start_conv_n`` outside ACQUISITION
or while ``i_start_acq`` is still high. A bunch adds at most one count, even with several wrong edges or with
a token refused because the chip already holds one (see `Chain readout`_).
After ``i_rst_n`` the inputs read as ``i_start_acq`` low and
``i_start_conv_n`` high, so an input already active then gives an edge in the
first bunch. The token is answered in every phase. A new train therefore
starts only after the previous one has been read out.

Only ``i_rst_n`` resets the sequencer. A soft reset completed in CONVERSION
or CONVERTED loses the map: the phase becomes CONVERTED without a map,
``o_chip_sat`` and ``o_pwr_adc`` fall, a conversion still waiting for
``ADC_SETTLE`` never starts, and every record sent until the next rise of
``i_start_acq`` is a no-map record with the soft-reset bit. A token that
arrives in CONVERTED in the same bunch clock as the soft reset takes the map
first, and its record is closed as described under `Chain readout`_. In the
other phases a soft reset changes neither the phase nor the outputs below.
In ACQUISITION the train goes on without the columns that the soft reset
cleared.

.. list-table:: Train outputs
   :header-rows: 1

   * - Output
     - High
   * - ``o_pwr_analog``
     - from the accepted rise of ``i_start_acq`` to the fall of
       ``i_start_acq``
   * - ``o_pwr_adc``
     - from the accepted fall of ``i_start_conv_n`` to the end of
       CONVERSION
   * - ``o_pwr_link``
     - from a token, in any phase, to this chip's ``o_end_readout``
   * - ``o_chip_sat``
     - in ACQUISITION, from one bunch clock after the column manager first
       reports fewer than two free columns; and from the start of the
       conversion, ``ADC_SETTLE`` bunches after the accepted fall of
       ``i_start_conv_n``; in both cases until the end of CONVERSION
   * - ``o_busy``
     - from the first acquired bunch with a valid hit to the
       ``o_end_readout`` that ends READOUT; BCID 0 and 1 and a vetoed
       bunch raise it, and the two bunches after acquisition, whose columns
       are still opened, do not

``CTRL.PWR_FORCE`` keeps the three power enables high. ``FE_SETTLE``,
``ADC_SETTLE`` and ``HOLD_LIMIT`` are shadow registers loaded at the rise of
``i_start_acq``. They are in force from the second bunch after the rise
(after the STOP when an I2C transaction is open then). Acquisition starts in
the first bunch whose count since the rise is at least the ``FE_SETTLE`` in
force, so the first two bunches of a train still compare with the previous
``FE_SETTLE``. The conversion starts in the first bunch whose count since
the accepted fall of ``i_start_conv_n`` is at least the ``ADC_SETTLE`` in
force, and 0 starts it in the bunch of that fall. The
conversion also waits until the last acquired bunch has been decided, which
is two bunches after acquisition ends, so that no column is committed after
the train event has been counted. With an ``ADC_SETTLE`` below 2 it can
therefore start up to two bunches later than the count gives.

Train capture
~~~~~~~~~~~~~

Columns are committed as in the continuous build but never released, and
accepts are ignored. ``o_chip_sat`` rises when fewer than two free columns
remain. Capture continues into the free columns, and blind bunches with a
valid hit are counted in ``CNT_BLIND``. When every column within ``DEPTH`` is
committed, each bunch with a valid hit is counted in ``CNT_DROPPED_HITS``
instead and its hits are dropped. The choice is made at the edge that decides
the bunch (the edge that starts bunch ``k + 2``), and a column counts as
committed while it is pending or with the core. A vetoed bunch is counted in
neither. The noise veto erases its bunch's column as in the continuous build.
The train is *saturated* when ``o_chip_sat`` rose during acquisition. A
column opened at the edge that samples the fall of ``i_start_conv_n`` still
counts as opened during acquisition, for ``o_chip_sat`` and for the saturated
flag.

As in the continuous build, the column of a bunch is opened with the
acquisition level of two bunches earlier. The first column of a train is
therefore opened for the bunch with BCID 2, and the last one for the second
bunch after acquisition ends. Hits in BCID 0 and 1 are not captured and not
counted.

``ADC_SETTLE`` bunches after the accepted fall of ``i_start_conv_n``, the
chip streams one train event to the core: the CONFIG entry in force, one
EVENT entry with the filled column count and the train number, and every
filled column in capture order. The core converts the columns as in the
continuous build at the resolution of that CONFIG entry and writes them into
the train map. CONVERSION ends when the core reports the end of the train
event, which for a train without a filled column follows the EVENT entry at
once. While the chip still drops the rest of a cut map (see `Chain
readout`_), CONVERSION ends only once the dropping has ended, so the header
of the new map is the next word that the chip reads. From the fall of
``i_start_conv_n`` to the fall of ``o_chip_sat`` a full memory at 12 bits
takes at most 139,000 core cycles.

The EVENT entry carries BCID 0 and the ``data_lost`` flag when the train is
saturated. It carries ``soft_reset`` when it is the first train event sent
to the core after a soft reset, and no other flag. Each COLUMN entry carries the
column's BCID, wrap count, hit and gain bits, bunch offset 0, and ``last`` on
the last column. The event holds every column of the train, the one of the
second bunch after acquisition ends included, because the conversion waits
until that column has been decided. A soft reset during the stream follows the rules of
`Column ownership`_: the columns not yet sent are erased and freed. A soft
reset completed in CONVERSION loses the train event whether or not its EVENT
entry has been sent (see `Train phases`_), and no entry of that event reaches
the core after the handshake. A train event still waiting in ``gr_l1m`` when
the handshake starts is dropped before its EVENT entry, and a conversion start
during a handshake or in the bunch clock in which it ends queues no event.
Both erase and free the train's columns, and the ``soft_reset`` flag goes to
the next train. A handshake that loses the map before the conversion start
erases and frees the train's columns within two bunch clocks after it ends,
and each column of the train's last bunches within two bunch clocks after
it is decided.

Train map
~~~~~~~~~

``gr_evb`` writes the map of the SPIROC digital part (Section IV) in column
order: for the ``k``-th filled column its BCID word, 36 time words and 36
charge words. The BCID word holds the column's wrap count and BCID, and each
time or charge word holds the channel's hit and gain bits with its code at
12-bit weight, as ``gr_wilk`` delivers it. The map holds the hit count (the
channel slots with the hit bit set, each counted once), the train
number and the saturated and soft-reset flags for the end-of-event word. A
channel that ``gr_ped`` suppresses is written with zero charge and time and
its hit bit clear, and keeps its gain bit. A channel masked in the event's
``CH_MASK`` is not converted and reads as a zero word apart from the gain
mode field, whatever an earlier train left in its slot. The map's end-of-event word carries the conversion
fault flag when any column of the train had a comparator timeout or a stuck
comparator (the continuous header's ``conv_timeout`` or ``conv_stuck``) and
the stale-pedestal flag when any column set ``ped_stale``. In the core
counters of the indirect window each train counts as one event built.
``TRUNC_LIMIT`` and ``DERAND_HW`` do not apply in the train build.

Each column is written as its channels are drained and is returned to
``gr_colmgr`` once they are written. After the last column, or at once for
a train without a filled column, ``gr_evb`` reports the end of the train event
and copies the map into the uplink FIFO in the order given in
``doc/architecture.rst`` (Train map in the uplink FIFO). The map of the next
train is started only after the last word of the previous map has entered the
FIFO. When the chip starts to drop the rest of a cut map (see `Chain
readout`_), ``gr_evb`` stops copying that map and ends it with one word that
carries ``eof``, so the next map can be started a few bunch clocks later.
``gr_evb`` therefore always has room for the whole train, and conversion
never waits for it. A core soft reset or the handshake of a bunch soft reset
empties the map and drops the words that have not yet entered the FIFO.

Chain readout
~~~~~~~~~~~~~

The rise of ``i_start_readout`` is the token. The chip takes it at the bunch
edge that samples the rise (edge 0). At edge 1 it drives ``o_dout`` with
``o_dout_oe`` and sends the record below, most significant bit first, one
bit per bunch clock, so a record of ``L`` bits occupies edges 1 to ``L``. It
releases ``o_dout_oe`` at edge ``L + 1`` and pulses ``o_end_readout`` at edge
``L + 2`` for one bunch clock. The chip holds the token from edge 0 to the end
of that pulse. Connect ``o_end_readout`` of each chip to ``i_start_readout``
of the next one.

.. list-table:: Chain record
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - header
     - 16
     - ``[15:13]`` 0b101, ``[12:8]`` filled column count, ``[7:0]`` chip ID
   * - BCID words
     - 16 each, one per filled column
     - ``[15:12]`` wrap count, ``[11:0]`` BCID
   * - column data
     - 36 time words then 36 charge words per filled column, 16 bits each
     - ``[15:14]`` gain mode, ``[13]`` hit, ``[12]`` gain, ``[11:0]`` code
   * - end of event
     - 32
     - ``[31:30]`` 0b11, ``[29]`` conversion fault, ``[28]`` stale
       pedestal, ``[27]`` truncated, ``[26]`` no map, ``[25]`` soft reset,
       ``[24]`` saturated, ``[23:14]`` hit count, ``[13:0]`` train number

A full map is 18,736 bits, 3.75 ms at 5 MHz, and its ``o_end_readout``
comes 18,738 bunch clocks after the token. Only the chip holding the token
drives the line.

The hold limit ``HOLD_LIMIT`` (default 20,000 bunch clocks, 4 ms at 5 MHz)
bounds the edge of ``o_end_readout``, counted from edge 0. A map word that
starts at edge ``p`` is sent only if ``p + 49 <= HOLD_LIMIT``, which leaves
room for the word, the end-of-event word, the released cycle and the pulse.
The first map word starts at edge 17 and word ``k`` at ``17 + 16 k``. When a
word does not fit, the chip sends no further map word and goes on with the
end-of-event word. The header and the end-of-event word are always sent, so
a ``HOLD_LIMIT`` below 50 acts as 50.

The end-of-event word of a map record is the one of the map, with the
truncated bit set when fewer map words were sent than the header's column
count announces. If the chip closes the record before it has read that word
from the map, it sends hit count 0, saturated 0, conversion fault 0, stale
pedestal 0 and the current train number instead. The chip reads that word
before it sends the first map word, so a record with a map word always ends
with the map's word, and one closed before its first map word can end with
either. The current train number is the number of the last train whose fall
of ``i_start_conv_n`` was accepted (0 before the first), which an ECR does
not change.

A chip answers the token in every phase. A chip without a converted map (a
train not converted, a map already read out, or a map lost to a soft reset)
sends a header with column count 0 and an end-of-event word with the no-map
bit, the current train number and, for a map lost to a soft reset, the
soft-reset bit, then passes the token. The no-map record is 48 bits long and
never carries the truncated bit or a fault flag. Whether the map is valid is
decided at edge 0. A token that arrives during CONVERSION therefore gets a
no-map record, and the map converted afterwards is sent at the next token
with its own train number. To read a train out, raise ``i_start_readout``
only after ``o_chip_sat`` of every chip has fallen.

A soft reset reaches the chip at most 20 bunch clocks after the STOP of its
write (see `Clocks and resets`_). A soft reset of either domain closes the
record at once. The word on the
line is completed, no further map word is sent, and the end-of-event word
carries the soft-reset bit and, if map words are left out, the truncated
bit. A soft reset that reaches the chip once its end-of-event word has
started changes nothing. A bunch soft reset waits until the chip has passed
the token, so the record is complete on the line before the unit is reset.
A token that arrives while a soft-reset handshake of either domain is in
progress is kept, and the chip takes it one bunch clock after the handshake ends
(two after a handshake that resets both domains). It then sends a no-map
record, with the soft-reset bit when the handshake lost the map (see `Train
phases`_). Each soft reset requested meanwhile delays the token by one
handshake (at most 12 bunch clocks), and the hold limit counts from the edge
at which the chip takes the token. The token is lost only to ``i_rst_n``.

The chip reads the map at the rate of the line. The map's header word must
reach the FIFO read side within two bunch clocks after edge 0, because its
column count goes out at edge 4, and every later word at least one word time
before it is sent. A word that is missing when it is needed closes the
record as the hold limit does, and a header that comes too late is sent with
column count 0. After a closed record the chip drops the rest of the map,
including a late header, so that the next map can follow. From the edge after
the release of the line it reads and drops one word per bunch clock up to the
word that carries ``eof``, which ``gr_evb`` places behind the words already
in the uplink FIFO or on their way to it (see `Train map`_). Unless a soft
reset comes first, the dropping therefore ends at most 24 bunch clocks after
the release. CONVERSION of the next train ends only after the dropping (see
`Train capture`_). A soft reset clears the FIFO and ends the dropping, and a
record during which the FIFO was cleared leaves nothing to drop.

A token that arrives while the chip holds a token, or keeps one through a
soft reset, is ignored and counted in ``CNT_WRONG_PHASE``. Each record sent
with the truncated bit adds 1 to ``CNT_TRUNCATED``, and each no-map record
sent with the soft-reset bit adds 1 to ``CNT_SRESET_LOST``. The chip signals
both counts at edge ``L + 1``, as it releases the line, and the counters hold
them from edge ``L + 2``, the edge of ``o_end_readout``.

Configuration
-------------

I2C
~~~

``gr_cfg`` is an I2C target at the 7-bit address ``{0b101, i_chip_id[3:0]}``.
It supports standard and fast mode: 400 kHz with the 40 MHz bunch clock and
100 kHz with the 5 MHz one. It never stretches the clock. SCL and SDA pass
through synchronizers and a spike filter that rejects pulses shorter than
50 ns: a new level is taken after three equal samples at 40 MHz and two at
5 MHz.

A write is ``START, address+W, register address, data...``, and the register
address increments after each data byte. A read sets the address with a
write, then ``repeated START, address+R`` and reads bytes from that address
on, incrementing after each; the master ends with NACK and STOP. The target
NACKs other addresses and releases SDA. Reading an unmapped address returns
0; writing it is ignored. Register address 0xFF increments to 0x00. The
address pointer advances after every byte, including a NACKed one, and a read
without a preceding address write starts at the current pointer (0 after
reset). General call is not supported.

Each written byte is stored at its ACK. A read returns the value as written;
the clamping rules in the map apply where the value is used. Multi-byte
fields are little endian
(lowest byte at the lowest address). Reading the lowest byte of a multi-byte
counter or status field (``AUTOMASK`` included) latches the whole field, so the
following bytes of the same read are consistent. The latch is dropped at any
START or STOP, so a read that starts at a higher byte returns live values.

Register map
~~~~~~~~~~~~

Access: RO read only; RW read and write; W1S self-clearing, reads 0; W1C
write 1 to clear a bit; WC any write clears the field. Taken: *shadow* at a
phase boundary; *config* at a phase boundary into a CONFIG entry;
*STOP* after the STOP of the write; *now* when written.

.. list-table::
   :header-rows: 1
   :widths: 7 18 8 10 8 10 39

   * - Addr
     - Name
     - Bits
     - Reset
     - Access
     - Taken
     - Function
   * - 0x00
     - CHIP_ID
     - 7:0
     - pins
     - RO
     - ---
     - ``i_chip_id``
   * - 0x01
     - BUILD_INFO
     - 7:0
     - 0x01 / 0x81
     - RO
     - ---
     - bit 7 train build, bits 6:0 version 1
   * - 0x02
     - CTRL
     - 2:0
     - 0
     - RW
     - STOP
     - bit 0 RUN, bit 1 CAL_EN, bit 2 PWR_FORCE
   * - 0x03
     - SOFT_RESET
     - 1:0
     - 0
     - W1S
     - STOP
     - bit 0 bunch domain, bit 1 core domain
   * - 0x04
     - LATENCY
     - 7:0
     - 128
     - RW
     - shadow
     - latency in bunches, 1 to 255 (0 is taken as 1)
   * - 0x05
     - WINDOW
     - 1:0
     - 0
     - RW
     - shadow
     - window in bunches, 0 to 3
   * - 0x06
     - DEPTH
     - 5:0
     - 32 / 16
     - RW
     - shadow
     - active column depth, 4 to the physical depth (clamped)
   * - 0x07
     - TRIG_CTRL
     - 2:0
     - 0
     - RW
     - shadow
     - bit 0 EXT_EN, bit 1 VALID_EN, bit 2 AUTOMASK_EN
   * - 0x08
     - BC0_OFFSET
     - 11:0
     - 0
     - RW
     - now
     - BCID loaded by BC0 and RESYNC
   * - 0x0A
     - RATE_WINDOW
     - 15:0
     - 40000
     - RW
     - shadow
     - rate counter window in bunches (0 is taken as 1)
   * - 0x0C
     - RATE_LIMIT
     - 15:0
     - 1000
     - RW
     - shadow
     - hits per window above which a channel is masked
   * - 0x0E
     - AQ_HIGH_WATER
     - 4:0
     - 12
     - RW
     - shadow
     - accept queue entries that assert ``o_busy``
   * - 0x0F
     - UPLINK_GAP
     - 7:0
     - 1
     - RW
     - now
     - idle words between frames (0 is taken as 1)
   * - 0x10
     - CH_MASK
     - 63:0
     - 0
     - RW
     - shadow, config
     - 1 masks a channel (trigger and conversion)
   * - 0x18
     - AUTOMASK
     - 63:0
     - 0
     - W1C
     - now
     - channels masked automatically
   * - 0x20
     - RESOLUTION
     - 3:0
     - 12
     - RW
     - config
     - ADC resolution R, 8 to 12 (clamped)
   * - 0x21
     - RAMP_RESET
     - 7:0
     - 40
     - RW
     - config
     - ramp reset in core cycles (0 is taken as 1)
   * - 0x22
     - RAMP_SETTLE
     - 7:0
     - 40
     - RW
     - config
     - ramp settling in core cycles
   * - 0x23
     - PED_CTRL
     - 3:0
     - 0
     - RW
     - config
     - bit 0 subtract low gain, bit 1 subtract high gain, bit 2 suppress
       low gain, bit 3 suppress high gain
   * - 0x24
     - TRUNC_LIMIT
     - 8:0
     - 511
     - RW
     - config
     - frame word limit, 4 to 511 (clamped)
   * - 0x26
     - DERAND_HW
     - 8:0
     - 384
     - RW
     - config
     - derandomizer words that assert ``o_busy``
   * - 0x28
     - FE_SETTLE
     - 15:0
     - 10
     - RW
     - shadow
     - train: front-end settling in bunches
   * - 0x2A
     - ADC_SETTLE
     - 15:0
     - 6
     - RW
     - shadow
     - train: ADC settling in bunches
   * - 0x2C
     - HOLD_LIMIT
     - 15:0
     - 20000
     - RW
     - shadow
     - train: hold limit in bunch clocks
   * - 0x2E
     - TP_CTRL
     - 13:0
     - 0x2800
     - RW
     - shadow
     - bit 0 ENABLE, bits 13:8 LATENCY in bunches (38 to 63, clamped);
       reads 0 in the train build
   * - 0x30
     - IND_ADDR
     - 15:0
     - 0
     - RW
     - now
     - bits 15:12 target, bits 11:0 index
   * - 0x32
     - IND_DATA
     - 63:0
     - 0
     - RW
     - now
     - write data, and read data when an access completes
   * - 0x3A
     - IND_CMD
     - 1:0
     - 0
     - W1S
     - STOP
     - bit 0 read, bit 1 write
   * - 0x3B
     - IND_STATUS
     - 2:0
     - 0
     - RO
     - ---
     - bit 0 BUSY, bit 1 NOT_READY, bit 2 ERROR
   * - 0x3C
     - FINE_CTRL
     - 0
     - 0
     - RW
     - config
     - bit 0 TIME_SRC: 0 Wilkinson time run, 1 interpolator stamp; reads 0
       in the train build
   * - 0x3E
     - GAIN_CTRL
     - 15:0
     - 0xF000
     - RW
     - config
     - bits 1:0 MODE: 0 EXTERNAL, 1 AUTO, 2 HIGH, 3 LOW; bits 15:4 SWITCH,
       the high-gain code at 12-bit weight from which AUTO picks the low
       gain; bits 3:2 read 0
   * - 0x40
     - BCID
     - 11:0
     - 0
     - RO
     - ---
     - current BCID
   * - 0x42
     - EVENT_COUNT
     - 23:0
     - 0
     - RO
     - ---
     - next event number
   * - 0x45
     - ORBIT
     - 15:0
     - 0
     - RO
     - ---
     - orbit counter
   * - 0x47
     - STATUS
     - 5:0
     - 0
     - RO
     - ---
     - bit 0 RUNNING, bit 1 BUSY, bit 2 SRESET, bit 3 CORE_RESET, bit 4
       TRAIN_PHASE, bit 5 FINE_LOCK (synchronized lock high and no discard
       pass running, whatever ``TIME_SRC``; 0 in the train build)
   * - 0x48
     - FREE_COLUMNS
     - 5:0
     - 0
     - RO
     - ---
     - free columns within ``DEPTH`` (the count ``gr_colmgr`` keeps)
   * - 0x49
     - AQ_LEVEL
     - 4:0
     - 0
     - RO
     - ---
     - accept-queue entries in use, CONFIG entries included
   * - 0x4A
     - TRAIN_PHASE
     - 2:0
     - 0
     - RO
     - ---
     - train phase: 0 IDLE, 1 ACQUISITION, 2 CONVERSION, 3 CONVERTED, 4
       READOUT, 5 DONE; 0 in the continuous build
   * - 0x50
     - CNT_FCMD_SEC
     - 15:0
     - 0
     - WC
     - now
     - fast commands with a corrected single error
   * - 0x52
     - CNT_FCMD_DED
     - 15:0
     - 0
     - WC
     - now
     - fast commands dropped for a double error
   * - 0x54
     - CNT_BLIND
     - 15:0
     - 0
     - WC
     - now
     - blind bunches with a valid hit
   * - 0x56
     - CNT_OVERFLOW
     - 15:0
     - 0
     - WC
     - now
     - overflow records
   * - 0x58
     - CNT_VETO
     - 15:0
     - 0
     - WC
     - now
     - noise vetoes sampled
   * - 0x5A
     - CNT_AUTOMASK
     - 15:0
     - 0
     - WC
     - now
     - channels masked automatically
   * - 0x5C
     - CNT_CONV_TIMEOUT
     - 15:0
     - 0
     - WC
     - now
     - converted columns with a comparator timeout
   * - 0x5E
     - CNT_CONV_STUCK
     - 15:0
     - 0
     - WC
     - now
     - converted columns with a stuck comparator
   * - 0x60
     - CNT_TRUNCATED
     - 15:0
     - 0
     - WC
     - now
     - frames with ``truncated`` in header 1 or in the end-of-event word
       (see `Cut frames`_), each counted once; in the train build, records
       with the truncated bit
   * - 0x62
     - CNT_WRONG_PHASE
     - 15:0
     - 0
     - WC
     - now
     - handshake edges in the wrong phase
   * - 0x64
     - CNT_SRESET_LOST
     - 15:0
     - 0
     - WC
     - now
     - events lost to soft resets, from the event-number gaps of the frames
       sent while a soft reset is pending (see `Events lost to a soft
       reset`_); in the train build, no-map records with the soft-reset bit
   * - 0x66
     - CNT_FRAMES
     - 31:0
     - 0
     - WC
     - now
     - frames sent; in the train build, chain records sent
   * - 0x6A
     - CNT_PED_STALE
     - 15:0
     - 0
     - WC
     - now
     - converted columns that used a stale pedestal entry
   * - 0x6C
     - CNT_DROPPED_HITS
     - 15:0
     - 0
     - WC
     - now
     - train: hits dropped with every column full
   * - 0x6E
     - CNT_TP_LOST
     - 15:0
     - 0
     - WC
     - now
     - trigger-primitive closures lost to a full holding queue; 0 in the
       train build
   * - 0x70
     - CNT_TP_MISSING
     - 15:0
     - 0
     - WC
     - now
     - trigger-primitive error words sent for a missing array entry; 0 in
       the train build
   * - 0x72
     - CNT_FINE_BAD_TAPS
     - 15:0
     - 0
     - WC
     - now
     - interpolator reads discarded for a tap pattern with no valid
       transition; 0 in the train build
   * - 0x74
     - CNT_FINE_NO_STAMP
     - 15:0
     - 0
     - WC
     - now
     - converted hit channels sent with time 0x800 in interpolator mode; 0
       in the train build
   * - 0x76
     - CNT_FINE_NO_BUNCH
     - 15:0
     - 0
     - WC
     - now
     - interpolator hits that found no bunch; 0 in the train build
   * - 0x78
     - CNT_FINE_LOCK_LOSS
     - 15:0
     - 0
     - WC
     - now
     - falls of the interpolator lock; 0 in the train build
   * - 0x7A
     - CNT_GAIN_LOW
     - 15:0
     - 0
     - WC
     - now
     - converted channels for which AUTO picked the low gain
   * - 0x7C
     - CNT_SEU_REG
     - 15:0
     - 0
     - WC
     - now
     - cycles in which the copies of a register-file bit disagreed (see `Upset counts`_)
   * - 0x7E
     - CNT_SEU_SHADOW
     - 15:0
     - 0
     - WC
     - now
     - cycles in which the copies of a shadow or other triplicated bit disagreed
   * - 0x80
     - CNT_SHADOW_ERR
     - 15:0
     - 0
     - WC
     - now
     - shadow check failures (see `Shadow check`_)
   * - 0x82
     - CNT_REG_CRC_ERR
     - 15:0
     - 0
     - WC
     - now
     - declared register signature faults (see `Checking the signatures`_)
   * - 0x84
     - CNT_TAB_CRC_ERR
     - 15:0
     - 0
     - WC
     - now
     - declared table signature faults
   * - 0x86
     - CRC_CTRL
     - 1:0
     - 0
     - RW
     - STOP
     - bit 0 REG_CHECK, bit 1 TAB_CHECK
   * - 0x87
     - CRC_STATUS
     - 2:0
     - 0
     - W1C
     - now
     - bit 0 REG_CRC_ERR, bit 1 TAB_CRC_ERR, bit 2 SHADOW_ERR
   * - 0x88
     - REG_CRC
     - 31:0
     - 0
     - RO
     - ---
     - register signature of the last complete pass
   * - 0x8C
     - REG_CRC_REF
     - 31:0
     - 0
     - RW
     - STOP
     - reference of the register signature
   * - 0x90
     - REG_CRC_PASSES
     - 7:0
     - 0
     - RO
     - ---
     - complete register passes, wrapping
   * - 0x91
     - TAB_CRC_PASSES
     - 7:0
     - 0
     - RO
     - ---
     - table results received, wrapping
   * - 0x94
     - TAB_CRC
     - 31:0
     - 0
     - RO
     - ---
     - table signature of the last result received
   * - 0x98
     - TAB_CRC_REF
     - 31:0
     - 0
     - RW
     - STOP
     - reference of the table signature

Counters saturate at their maximum. A write to any byte of a counter clears
the whole counter; an increment in the same bunch as the clear is lost.

Lost closures are passed from the core to ``CNT_TP_LOST`` one per core
cycle, so a burst of ``n`` losses has reached the register ``n / 9 + 8``
bunch clocks after its last loss. The core holds up to 65,535 losses not yet
passed on, so the register reaches its saturated value whenever more are
lost. ``CNT_TP_MISSING`` counts in the bunch of
the error word. A soft reset never adds to either counter by itself.

``CNT_CONV_TIMEOUT``, ``CNT_CONV_STUCK`` and ``CNT_PED_STALE`` count
converted columns, in both builds. A column adds one to each counter whose
condition it meets, however many of its channels do:

* ``CNT_CONV_TIMEOUT``, at least one enabled channel timed out in the charge
  or the time run (``conv_timeout``);
* ``CNT_CONV_STUCK``, at least one enabled channel was high at the start of
  the charge or the time run (``conv_stuck``);
* ``CNT_PED_STALE``, at least one channel was processed with subtraction or
  suppression enabled for its gain and a pedestal entry of another
  resolution (``ped_stale``), a channel suppressed afterwards included.

``gr_wilk`` makes the first two counts in the core cycle after the column's
time run ends, and ``gr_ped`` makes the third when the column's end
entry leaves its pipeline, after the column's last channel. A count made
reaches the register within eight bunch clocks, at any ratio of the two
clocks, and counts made close together are never merged: several columns
that end within one bunch clock add together. A column is counted even when
its event is later truncated, cut or lost, but a soft reset that aborts the
column before a count is made drops that count. A soft reset of either
domain never adds a count and never loses one already made. ``i_rst_n``
clears the counters and any count still on its way. The core counters of the
indirect window count channels instead.

``FREE_COLUMNS``, ``AQ_LEVEL`` and ``TRAIN_PHASE`` are copied into ``gr_cfg``
every bunch clock, one bunch clock behind the unit that keeps them, and read
as they stand. A read byte is fetched at the falling SCL edge that ends the
address byte (first byte of a read) or at the rising SCL edge of the
master's ACK of the previous byte, as ``gr_cfg`` sees these edges behind its
input filter. Each register fits in one byte, so a read latches nothing. After
``i_rst_n`` each reads 0 for one bunch clock and then follows its unit, so
``FREE_COLUMNS`` reads ``DEPTH`` from the second bunch clock on.

* ``FREE_COLUMNS`` counts the free columns below ``DEPTH`` (as in force,
  clamped to 4 and to the column count). A column leaves the count at the
  bunch edge that opens it and returns at the edge that erases it: a
  rejected column at its decision, a released column, a column returned by
  the core, and at a soft reset every column held by the core. A commit does
  not change the count. While columns are opened (the continuous build while
  running, the train build in ACQUISITION) the open column and the one
  waiting for its decision are not free, so a running continuous chip
  without hits reads ``DEPTH - 2``. It reads ``DEPTH`` when no column is
  open, waiting, pending, queued or in the core, and so in CONVERTED,
  READOUT and DONE.
* ``AQ_LEVEL`` counts the accept-queue entries, 0 to 16: event entries and
  CONFIG entries (overflow records are counted on an entry and are not
  entries). An event entry joins at the bunch edge that takes its accept (in
  the train build, the start of conversion) and leaves at the edge where
  the stream writer writes its last entry into the stream crossing: its last
  COLUMN entry, its EVENT entry when it has no column, or its last overflow
  record. A CONFIG entry joins at the edge where the snapshot loads (see
  `Shadow registers and phase boundaries`_), unless it replaces the previous
  one, and leaves when it is written. Alone in the queue and with room in the
  crossing, it stays one bunch clock. In the train build the queue holds only
  the train's EVENT entry and those CONFIG entries, so ``AQ_LEVEL`` reads 1
  from the start of conversion until the train's last COLUMN entry has
  entered the eight-entry crossing, and 0 otherwise, apart from one bunch
  clock after a rise of ``i_start_acq``, after ``i_rst_n`` and after a bunch
  soft reset. The core takes a COLUMN entry out of the crossing only when it
  starts that column's conversion, once the previous column's time run has
  ended and its channels have left ``gr_wilk``, so it never holds more than
  one COLUMN entry beyond the crossing. In a train of ``n`` filled columns,
  with ``n`` of 10 or more, the last COLUMN entry therefore enters the
  crossing no earlier than the end of the time run of column ``n - 9``,
  counted from 1 in capture order, and ``AQ_LEVEL`` reads 1 at least until
  then.
* ``TRAIN_PHASE`` holds the sequencer phase with the codes of the register
  map. It reads 0 in the continuous build.

Triplication
~~~~~~~~~~~~

Every RW register and every shadow register is held in three copies with a
majority vote, and the voted value is written back into all three copies
every bunch clock, so a single upset in one copy is corrected at the next
edge. Each copy is its own module instance that synthesis must keep. Counters
and the I2C target are not triplicated.

Shadow registers and phase boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Registers marked *shadow* are used by the bunch-domain units only through
their shadows, and registers marked *config* reach the core only through a
CONFIG entry. Both load at a phase boundary. A boundary that falls inside an
I2C transaction (between a START and the next STOP, to any address) is
applied right after the STOP, so a multi-byte setting is never torn. A write
to ``CTRL`` also takes effect only while no transaction is open. The boundary's other
effects (BCID set by RESYNC, run start) are not delayed.

Indirect window
~~~~~~~~~~~~~~~

The pedestal tables, the core counters and the statistics run live in the
core domain and are reached through ``IND_ADDR``, ``IND_DATA`` and
``IND_CMD``. Write the address (and the data for a write), then set a bit of
``IND_CMD`` (both bits set is a read). ``IND_DATA`` is loaded only by a
successful read. ``NOT_READY`` and ``ERROR`` clear when the next command
starts. ``IND_STATUS.BUSY`` is high until the access completes; then a
read's data is in ``IND_DATA``. An access issued while the core is in reset
completes at once with ``NOT_READY`` set and ``IND_DATA`` unchanged. An
unknown target or index completes with ``ERROR``. A command written while
``BUSY`` is ignored. The core serves an access between columns, so it can
wait for up to one column's conversion (22 µs at 12 bits); poll ``BUSY``.

.. list-table:: Indirect targets
   :header-rows: 1

   * - Target
     - Index
     - Data
     - Access
   * - 0 pedestal table
     - ``gain * channels + channel``
     - the 64-bit entry
     - read, write
   * - 1 core counters
     - 0 columns converted, 1 comparator timeouts, 2 stuck comparators, 3
       events built, 4 events truncated, 5 stale pedestal uses (timeouts,
       stuck and stale count channels, before suppression)
     - 32-bit saturating count in bits 31:0
     - read; a write clears
   * - 2 statistics
     - 0 control and status
     - write: bits 3:0 K, bit 4 gain, bit 8 start, bit 9 abort; read: bit 0
       busy, bit 1 done, bit 2 aborted, bit 3 aborted by a resolution
       change, bits 7:4 K, bit 8 gain, bit 9 aborted by a gain-mode change
     - read, write
   * -
     - 1 channel enable mask
     - bit per channel
     - read, write
   * -
     - 2 unfilled buckets
     - bit per channel, set for an enabled bucket that did not fill
     - read (a write answers ``ERROR``)
   * - 3 trigger-primitive settings
     - 0 to 63 channel ``ch``
     - bits 7:0 ``OFFSET``, bits 9:8 ``TP_CELL``, bit 10 ``TP_EN``; after
       ``i_rst_n`` offset 0, cell ``ch / 16``, enabled
     - read, write
   * -
     - 64 to 67 cell ``c`` (index ``64 + c``)
     - bits 13:0 ``TP_THR``, 0 after ``i_rst_n``
     - read, write

Target 3 exists only in the continuous build, and the train build answers
it with ``ERROR``. Another index of target 3 answers ``ERROR``, and bits
above a field are ignored on a write and read as 0. Target 3 answers
without waiting for the column in progress: a read at once, and a write at
the next bunch, when it takes effect.

A control write without the start bit sets K and the gain while no run is
busy. While a run is busy only the abort bit acts. The mask takes effect at
the next start. A write answer echoes its data, and an error answers data 0.
The mask and the unfilled buckets have one bit per channel of the build.
The bits above it (63:36 in the train build) always read 0, and a mask write
ignores them.

A table write during a statistics run lands; the run's finalization later
overwrites the entries it fills. A start while a run is busy is ignored. K
outside 4 to 10 is clamped. After ``i_rst_n``, K is 4, the gain is 0 and the
channel enable mask is 0.

``done`` is set at every end of a run, including an abort. ``aborted`` is set
by every abort, bit 3 as well when a resolution change caused it, and bit 9
when a change of ``GAIN_CTRL.MODE`` caused it. Both can be set by one
CONFIG entry. The
core counters of comparator timeouts and stuck comparators count a channel
once per column.

Readback signatures and upset counters
--------------------------------------

The register file and the shadows are triplicated and repaired every bunch
clock, and the pedestal tables and the trigger-primitive settings are not
protected at all. This part of ``gr_cfg`` lets you see what upsets do to
them. Upset counters count the corrections of the triplicated state. Two
CRC-32 signatures, one of the register file and one of the per-channel
tables, are computed all the time, and each can be read in one access and
compared on the chip with a reference that you write. A check of the shadows
against the register file covers the settings in use in the bunch domain.
The feature has no pins of its own, and the frames and chain records do not
change.

Both signatures are zlib's CRC-32 (reflected polynomial 0xEDB88320, initial
value 0xFFFFFFFF, final inversion) over the bytes of an image in the order
of its table, so ``zlib.crc32(bytes(image))`` gives the value that the chip
reads back.

Upset counts
~~~~~~~~~~~~

Every triplicated register reports each bunch clock in which its three
copies do not all agree. A single upset of one copy is repaired by the
write-back at the next edge, so it gives one such bunch clock, or none when
it lands too close to an edge for the compare to settle. The reports are
ORed into one flop, passed through a second flop and counted, so the count
is made in the third bunch clock after the upset. Two groups are counted
apart:

* ``CNT_SEU_REG``: the register file, that is every RW register including
  ``CRC_CTRL``, ``REG_CRC_REF`` and ``TAB_CRC_REF``;
* ``CNT_SEU_SHADOW``: the bunch-domain shadows, the CONFIG snapshot, the
  applied ``CTRL`` and the trigger-primitive shadow.

A counter adds at most one for each upset, and several upsets in one bunch
clock count once in their group. Upsets in consecutive bunch clocks count
once each. Two copies of one bit upset in the same bunch clock count once
and change the voted value, which the vote cannot repair (see `Shadow
check`_ and `Checking the signatures`_). A register write loads all three
copies and never counts, and nothing is counted while ``i_rst_n`` is low.

Shadow check
~~~~~~~~~~~~

Every bunch clock, ``gr_cfg`` compares each voted shadow with the value
that the next phase boundary would load into it from the register file,
clamping included:

* the bunch-domain shadows of ``LATENCY``, ``WINDOW``, ``DEPTH``,
  ``TRIG_CTRL``, ``RATE_WINDOW``, ``RATE_LIMIT``, ``AQ_HIGH_WATER``,
  ``CH_MASK``, ``FE_SETTLE``, ``ADC_SETTLE``, ``HOLD_LIMIT`` and ``TP_CTRL``;
* the CONFIG snapshot of ``CH_MASK``, ``RESOLUTION``, ``RAMP_RESET``,
  ``RAMP_SETTLE``, ``PED_CTRL``, ``TRUNC_LIMIT``, ``DERAND_HW``,
  ``FINE_CTRL`` and ``GAIN_CTRL``;
* the applied ``CTRL`` against ``CTRL``.

The shadows may differ from their registers after a write until the next
boundary. A data byte written to a register marked *shadow* or *config*
therefore opens a window, at its ACK, in which the shadows and the snapshot
are not compared, and the next boundary load closes it. A data byte written
to ``CTRL`` opens the window of the applied ``CTRL`` until its transaction
ends. Outside its window a difference sets ``SHADOW_ERR`` within three bunch
clocks of the change, and ``CNT_SHADOW_ERR`` counts each change from no
difference to a difference. A double upset of one shadow bit, which the
register signature cannot see, is found this way, and so is a double upset
of a shadowed register, whose shadow then no longer matches. The next
boundary reloads the shadow and ends the difference.

The core's working copies of the settings, which travel in the CONFIG entry
and are held by each core unit in stream order, are not covered. They are
loaded again at every phase boundary.

Register signature
~~~~~~~~~~~~~~~~~~

A walker reads the register image one byte per bunch clock, in the order of
the table below, and folds each byte into its CRC state. Each image byte is
the value that a read of its address returns, so the bits a read returns as
0 are 0 (in the train build ``TP_CTRL`` and ``FINE_CTRL`` whole), and the
bits that a read returns as written are in it as written (``CH_MASK``
63:36 in the train build, bits 7:1 of ``TP_CTRL``). The image leaves out the read-only and self-clearing
registers, ``AUTOMASK``, the indirect window, the counters and this
feature's own registers.

.. list-table:: Register image (40 bytes, both builds)
   :header-rows: 1
   :widths: 10 12 30 48

   * - Byte
     - Address
     - Register
     - Bits in the byte
   * - 0
     - 0x02
     - ``CTRL``
     - 2:0, bits 7:3 are 0
   * - 1
     - 0x04
     - ``LATENCY``
     - 7:0
   * - 2
     - 0x05
     - ``WINDOW``
     - 1:0
   * - 3
     - 0x06
     - ``DEPTH``
     - 5:0
   * - 4
     - 0x07
     - ``TRIG_CTRL``
     - 2:0
   * - 5, 6
     - 0x08, 0x09
     - ``BC0_OFFSET``
     - 7:0, then 11:8 in bits 3:0
   * - 7, 8
     - 0x0A, 0x0B
     - ``RATE_WINDOW``
     - 7:0, 15:8
   * - 9, 10
     - 0x0C, 0x0D
     - ``RATE_LIMIT``
     - 7:0, 15:8
   * - 11
     - 0x0E
     - ``AQ_HIGH_WATER``
     - 4:0
   * - 12
     - 0x0F
     - ``UPLINK_GAP``
     - 7:0
   * - 13 to 20
     - 0x10 to 0x17
     - ``CH_MASK``
     - 7:0 to 63:56
   * - 21
     - 0x20
     - ``RESOLUTION``
     - 3:0
   * - 22
     - 0x21
     - ``RAMP_RESET``
     - 7:0
   * - 23
     - 0x22
     - ``RAMP_SETTLE``
     - 7:0
   * - 24
     - 0x23
     - ``PED_CTRL``
     - 3:0
   * - 25, 26
     - 0x24, 0x25
     - ``TRUNC_LIMIT``
     - 7:0, then 8 in bit 0
   * - 27, 28
     - 0x26, 0x27
     - ``DERAND_HW``
     - 7:0, then 8 in bit 0
   * - 29, 30
     - 0x28, 0x29
     - ``FE_SETTLE``
     - 7:0, 15:8
   * - 31, 32
     - 0x2A, 0x2B
     - ``ADC_SETTLE``
     - 7:0, 15:8
   * - 33, 34
     - 0x2C, 0x2D
     - ``HOLD_LIMIT``
     - 7:0, 15:8
   * - 35, 36
     - 0x2E, 0x2F
     - ``TP_CTRL``
     - 7:0, then 13:8 in bits 5:0
   * - 37
     - 0x3C
     - ``FINE_CTRL``
     - bit 0
   * - 38, 39
     - 0x3E, 0x3F
     - ``GAIN_CTRL``
     - 7:0 with bits 3:2 as 0, then 15:8

A pass reads byte 0 in its first bunch clock and byte 39 in its fortieth.
At the edge that ends the fortieth, ``REG_CRC`` takes the inverted CRC
state and ``REG_CRC_PASSES`` increments, and the next pass reads byte 0 in
the following bunch clock. A pass therefore takes 40 bunch clocks, 1 µs at
40 MHz and 8 µs at 5 MHz. The first pass starts in the first bunch clock
after ``i_rst_n``, and ``REG_CRC`` reads 0 until it ends.

A pass must describe the image as it stood after a complete write. The ACK
of a data byte written to an address of the image discards the pass in
progress, a pass that would end in that bunch clock included. The walker
then stays at byte 0 with its initial state until the transaction ends, and
starts a new pass in the following bunch clock. A transaction ends at its
STOP. As for the phase boundaries, a repeated START does not end it, so a
write followed by a repeated START and a read holds the walker until the
STOP, and a transaction that never sees a STOP holds it until a STOP or
``i_rst_n``. Reads, the register address byte of every transaction and data
bytes written to other addresses discard nothing, so polling
``REG_CRC_PASSES`` never stops the passes. After a write, a pass that
starts after its STOP gives the new signature, so ``REG_CRC_PASSES``
advancing by two after the STOP is enough to wait.

Table signature
~~~~~~~~~~~~~~~

The core unit ``gr_tabcrc`` computes the signature of the table image one
byte per core cycle. It reads the pedestal table through a read-only scan
port of ``gr_ped``, which is served only in core cycles when the table port
has no other user (the stream, a statistics finalization, an indirect
access or the default fill), so the scan never delays them. In the
continuous build it then reads the settings of ``gr_tp`` through a scan port
into its flops. That port is a registered read of the settings flops, which
has no other user, so it never waits. The statistics accumulators are working state and are not
in the image.

.. list-table:: Table image
   :header-rows: 1
   :widths: 22 18 60

   * - Bytes
     - Build
     - Content
   * - 0 to 8N - 1
     - both
     - the 64-bit pedestal table entry of each index ``i = gain * channels
       + channel`` from 0 to N - 1, in index order, as the indirect window
       reads it, least significant byte first (N is 128 in the continuous
       build and 72 in the train build)
   * - 1024 to 1151
     - continuous
     - for each channel 0 to 63, the 16-bit value that target 3 reads at
       index ``ch`` (bits 7:0 ``OFFSET``, bits 9:8 ``TP_CELL``, bit 10
       ``TP_EN``, bits 15:11 as 0), least significant byte first
   * - 1152 to 1159
     - continuous
     - for each cell 0 to 3, the 16-bit value that target 3 reads at index
       ``64 + c`` (bits 13:0 ``TP_THR``, bits 15:14 as 0), least significant
       byte first

The image is 1,160 bytes in the continuous build and 576 bytes in the
train build. With the table port idle a pass takes at most 1,200 core
cycles in the continuous build and 620 in the train build. The port is
free for most of every column period, because a drain takes at most two
cycles per channel against at least 256 cycles of ramp, so a pass takes a
few column periods under full load.

Every write into the image restarts the pass in progress: a write of
target 0 or target 3 through the indirect window, each entry written by the
finalization of a statistics run, and each entry of the default fill after
``i_rst_n``, whatever value it writes. ``gr_tabcrc`` also reports each such
write to ``gr_cfg``. A finished pass hands its result to ``gr_xdom``, which
carries one message at a time to ``gr_cfg`` on a request and acknowledge
handshake, with the data held until acknowledged. A message is a write
report or a result. A pending write report is sent before a result, so a
result never reaches ``gr_cfg`` ahead of the report of a write that came
before its pass. Reports of several writes that wait together are sent as
one. A report already offered to the crossing is held unchanged, so the
writes made while it waits there are sent in the next report. Each result that reaches ``gr_cfg`` loads ``TAB_CRC`` and increments
``TAB_CRC_PASSES``, and the walker starts its next pass as soon as it has
handed over the result. As for the register signature,
``TAB_CRC_PASSES`` advancing by two after the write has completed
(``IND_STATUS.BUSY`` clear, or the statistics run done) is enough to wait.

Checking the signatures
~~~~~~~~~~~~~~~~~~~~~~~

``REG_CHECK`` and ``TAB_CHECK`` in ``CRC_CTRL`` enable the two compares.
The walkers and the results on their way are not triplicated, so an upset
there gives one wrong pass. A real fault of an image repeats exactly, so a
fault is declared only when two compared passes in a row give the same
value and it differs from the reference.

Each compare is in one of two states. It is matching after it resumes, and
becomes faulty when a compared pass gives the value of the previous
compared pass and that value differs from the reference (``REG_CRC_REF`` or
``TAB_CRC_REF``). It returns to matching when a compared pass equals the
reference. Every compared pass that declares a fault in this way sets the
sticky status bit (``REG_CRC_ERR`` or ``TAB_CRC_ERR``), also while the
compare is already faulty, and the counter (``CNT_REG_CRC_ERR`` or
``CNT_TAB_CRC_ERR``) counts each change from matching to faulty, so a
lasting fault counts once. A single wrong pass between right passes never
declares a fault.

A change of an image is not a fault. The ACK of a data byte written to an
address of the register image suspends the register compare, and a write
report suspends the table compare. A suspended compare compares nothing.
A compare resumes at the end of a transaction that wrote any byte of its
reference, or that set its enable bit while it was clear. It then forgets
the previous compared pass, returns to matching and compares the passes
that start after that end:

* the register compare takes the first pass that starts after the STOP;
* for the table compare, ``gr_cfg`` sends a restart request to
  ``gr_tabcrc`` after the STOP. ``gr_tabcrc`` abandons its pass and starts
  a new one, and each result carries the request it followed, so a result
  in flight from an earlier pass still loads ``TAB_CRC`` but is not
  compared.

Clearing an enable bit stops its compare and returns it to matching. A
faulty compare stays faulty while its image is unchanged, so after a
declared fault you can read the signature, find the change, restore it or
accept it, and write the reference again.

Use the checks in this order:

#. Write the settings or the tables, and wait for the write to complete.
#. Wait until ``REG_CRC_PASSES`` or ``TAB_CRC_PASSES`` has advanced by two.
#. Read ``REG_CRC`` or ``TAB_CRC`` and check it against your own zlib
   CRC-32 of the image, or keep it.
#. Write it into ``REG_CRC_REF`` or ``TAB_CRC_REF`` in one transaction, and
   set the enable bit if it is clear.

A statistics run rewrites pedestal entries when it ends, so write the new
table reference after each run. A reference written in several transactions
resumes the compare at the end of each, and a fault is declared when the
first part is wrong long enough for two passes.

``REG_CRC`` and ``TAB_CRC`` read as one latched field, like the
multi-byte counters. ``CRC_STATUS`` bits are cleared by writing 1, and a bit
set in the same bunch clock as its clear stays set. The five counters
saturate at 65,535 and clear on a write to any of their bytes, like the
other counters.

Resets
~~~~~~

``i_rst_n`` clears every register of this feature, the references and the
counters included, so both compares start disabled. ``REG_CRC``,
``TAB_CRC`` and both pass counts read 0 until the first result. A bunch
soft reset does not touch ``gr_cfg``, so the signatures, the references,
the status, the counters, the walker and both compares carry on through
it. A core soft reset abandons the table pass in progress, and the walker
starts a new pass once the core has left reset. The messages of the table
crossing and a pending write report are kept, because the crossing is
cleared only by ``i_rst_n``, and the table compare goes on with the first
result after it. A soft reset changes no table word. The scan ports accept
no request while the core is in reset.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Figure
   * - Register pass
     - 40 bunch clocks
   * - Register fault after a double upset of an image bit
     - declared at the end of the second equal pass, within three passes
       (120 bunch clocks) of the upset
   * - Table pass, table port idle
     - at most 1,200 core cycles (continuous), 620 (train)
   * - Table fault after a changed table word
     - declared by the second compared result after the change, within
       three passes and the crossing
   * - Shadow check
     - ``SHADOW_ERR`` within three bunch clocks of a changed shadow
   * - Upset count
     - made in the third bunch clock after the upset


Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - fast command with one bit error
     - corrected, ``CNT_FCMD_SEC``
   * - fast command with two bit errors
     - taken as IDLE, ``CNT_FCMD_DED``, ``cmd_error`` on the next accepted
       event
   * - blind bunch with a valid hit
     - hits lost, ``CNT_BLIND``, ``data_lost`` on an event whose window
       covers it
   * - accept with the accept queue full
     - overflow record in order, columns released, ``CNT_OVERFLOW``
   * - event longer than ``TRUNC_LIMIT``
     - words dropped, ``truncated``, ``CNT_TRUNCATED``
   * - comparator never fires
     - full-scale code, ``conv_timeout``, counted
   * - comparator high at ramp start
     - code 0, ``conv_stuck``, counted
   * - statistics bucket not filled
     - run ends on abort, bucket listed as unfilled, entry unchanged
   * - resolution change during statistics
     - run aborted, flagged in the statistics status
   * - gain-mode change during statistics
     - run aborted, flagged in the statistics status
   * - high-gain comparator never fires, AUTO
     - low gain picked, not a fault; ``CNT_GAIN_LOW``
   * - picked gain's comparator never fires, dual modes
     - full-scale code, ``conv_timeout``, counted
   * - either comparator high at ramp start, dual modes
     - its code 0, ``conv_stuck``, counted
   * - pedestal entry of another resolution
     - entry used, ``ped_stale``, counted
   * - hold limit reached in the chain
     - truncated record, token passed
   * - handshake edge in the wrong phase
     - ignored, ``CNT_WRONG_PHASE``
   * - soft reset in traffic
     - handshake, in-flight events dropped and counted, ``soft_reset`` on
       the first frame after the lost events
   * - indirect access with the core in reset
     - completes with ``NOT_READY``
   * - trigger-primitive closure with its holding queue full
     - closure lost, ``CNT_TP_LOST``, error bit in its bunch's word
   * - trigger-primitive array entry with another tag
     - error word, ``CNT_TP_MISSING``
   * - trigger-primitive sum above 16,383
     - saturated at 16,383
   * - interpolator tap pattern with no valid transition
     - read discarded, register cleared, ``CNT_FINE_BAD_TAPS``; the hit has
       no stamp, or the bunch has no reference edge
   * - interpolator hit with no candidate bunch in range (no reference
       edge, no column message, or placed 32 bunches late)
     - no stamp, ``CNT_FINE_NO_BUNCH``
   * - interpolator hit whose candidates in range have no column
     - no stamp, not counted
   * - bunch without a reference edge
     - the bunch takes no stamp
   * - hit channel without a stamp, interpolator mode
     - time 0x800, ``no_stamp``, ``CNT_FINE_NO_STAMP``
   * - interpolator edge while its register is full or being cleared
     - not latched; the channel keeps the stamp of the earlier edge or has
       none
   * - interpolator lock low
     - every register read and discarded, no stamp, ``CNT_FINE_LOCK_LOSS``
       per fall, ``STATUS.FINE_LOCK`` low, a discard pass after the lock
       returns
   * - stamp for a column that its bunch no longer owns
     - dropped

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - accept and release on the same bunch
     - disjoint by construction: the release covers bunch ``A - L - W - 1``
       and earlier
   * - two accepts whose windows overlap
     - each column goes to the earlier accept
   * - noise veto in the same bunch as a new hit
     - the veto erases only the previous bunch's column
   * - erase and select of one column in one bunch
     - the memory erases first, then captures
   * - release, return and commit in one bunch
     - all taken; each frees or commits a different column
   * - phase boundary during an I2C write
     - shadows and CONFIG load after the STOP
   * - soft-reset bit written
     - acts after the STOP, so the write is acknowledged
   * - table access during conversion
     - served after the column in progress
   * - table write during a statistics run
     - lands; finalization overwrites filled entries
   * - throttle during a frame
     - the frame completes; the next waits
   * - bunch soft reset during a frame
     - the frame completes first
   * - core soft reset during a frame
     - the frame is padded and closed with ``truncated``
   * - accept during a soft-reset handshake
     - numbered, lost and counted; the flag moves to the first accept taken
       after the handshake
   * - counter clear and increment in one bunch
     - the increment is lost
   * - trigger-primitive setting written while the link runs
     - in force from the next bunch; the words of a few bunches can mix old
       and new settings
   * - trigger-primitive latency changed at a boundary
     - acts at once; no bunch is described twice
   * - two closures of one cell in one core cycle
     - one is added, the other waits its round-robin turn
   * - closure and finalization of the same bunch
     - cannot meet: finalization comes ``F`` bunches after the bunch
   * - ECR and accept
     - cannot meet (one command per bunch); the accept after an ECR is
       event 0
   * - ECR while a soft reset is pending
     - a frame numbered below the expected one adds its own number to
       ``CNT_SRESET_LOST``
   * - reference and hit registers ready in the same cycle
     - the reference is read first; the hits follow round robin
   * - interpolator edge within 32 units of a reference edge
     - stamped for both bunches, each relative to its own reference edge
   * - two stamps for one channel of one bunch
     - the first one written stays
   * - column message and stamp write for one column in one cycle
     - the message applies first, so a stamp of the column's previous bunch
       is dropped
   * - conversion drain and stamp write on the store port in one cycle
     - they take turns; the drain stalls for the cycles it loses
   * - drain of a column whose bunch is not complete, interpolator mode
     - the drain waits with its results held
   * - ``TIME_SRC`` changed at a boundary with events in flight
     - each event follows the value in its CONFIG entry; stamps are kept
       for every bunch in both modes
   * - clear of a register and a new edge on it
     - an edge during the clear cycle or less than 0.3 ns after it is lost;
       a later one is read after the hold-off
   * - lock falls while registers are being read
     - reads from the cycle the synchronized lock is low are discarded
   * - ``GAIN_CTRL`` changed at a boundary with events in flight
     - each event follows the mode and level in its CONFIG entry
   * - gain mode and resolution changed at one boundary
     - both apply from the same CONFIG entry; a statistics run aborts with
       bits 3 and 9 set
   * - high-gain code exactly at ``SWITCH``
     - the low gain is picked

Column ownership
----------------

Every column is in exactly one state: free, open, waiting for its decision,
pending in ``gr_l1m``, queued in an accept entry, in the core, or returning.
The protocol that moves it between them is model-checked (``make model``, see
``doc/column_protocol.rst``). The model fixed the following rules, which the
RTL follows:

* On one bunch edge the waiting column is decided first, then the accept is
  matched, then expired columns are released, and a free column is opened
  last. A column freed on that edge can be opened on the same edge.
* An accept that finds the queue full adds one to the overflow count of the
  last entry; the stream writer sends one empty EVENT entry per overflow
  after that entry's columns.
* A soft reset that lands after the EVENT entry of the head queue entry has
  been sent, but before all its COLUMN entries, drops that entry: its
  remaining columns are released and its event is lost. Its overflow records
  stay queued.
* When the bunch side raises the soft-reset request it stops reading the
  return FIFO as well as writing the stream FIFO. Columns still in the return
  FIFO are freed by the clear with the other columns held by the core.
* The core clears its own crossing pointers one core cycle before it raises
  the acknowledge; the bunch side clears its pointers one bunch cycle before
  it drops the request. Each side therefore sees the other's cleared pointers
  no later than the handshake level that follows them, and reads no stale
  entry after it resumes.

