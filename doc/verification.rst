Gustavia-ROC verification
=========================

The top-level tests drive ``gr_cont_top`` from a stimulus file and compare
the uplink frames and the trigger-primitive words with those predicted by a
Python reference model. The
stimulus file lists what happens on the chip's inputs, bunch by bunch. The
testbench replays it, models the analog memory and the comparators, and runs
the I2C master. The model (``dv/model/gr_model.py``) reads the same file and
writes the frames the chip must send. Both are built from
``doc/interface.rst`` alone, so the model is an independent check of the
RTL.

Running the model
-----------------

The model needs Python 3.11 and NumPy. To generate the stimulus cases and
check each one against its intent, run from the repository root:

.. code-block:: sh

   python3 dv/model/gen_cases.py --out dv/tests/cases --model-out build/model
   python3 dv/model/gen_tp_cases.py --out dv/tests/cases --model-out build/model
   python3 dv/model/gen_fine_cases.py --out dv/tests/cases --model-out build/model
   python3 dv/model/gen_loss.py --bunches 50000 --out dv/tests/cases/loss_short.stim --model-out build/model/loss_short
   python3 dv/model/gen_loss.py --out build/model/loss_long.stim --model-out build/model/loss_long

The last command writes the 2-million-bunch loss case into ``build/``,
because its stimulus is about 15 MB. It takes about two and a half minutes
of processor time and 1.5 GB of memory.

The statistics case over 1,024 events (``stats_k10``) is also too large to
keep in ``dv/tests/cases``. Generate it into ``build/`` and run it with
plusargs, as the loss target does:

.. code-block:: sh

   python3 dv/model/gen_cases.py --case stats_k10 --out build/stats --model-out build/stats/model
   tools/sim run dv/units/cont_top/files.f tb_cont_top build/stats/sim 30 +case=stats_k10 \
     +stim=build/stats/stats_k10.stim +model_dir=build/stats/model

The case converts at 12 bits and takes about 1.2 million bunches.

To run the model on one stimulus file:

.. code-block:: sh

   python3 dv/model/gr_model.py --stim dv/tests/cases/smoke.stim --out build/model/smoke

The model's own tests run with ``python3 -m unittest discover dv/model``.
``test_tp_model.py`` checks the compression table, the tags of leading
edges, the start rule and the latency change of the link, and the bounds
of closures lost in a busy cell. The other tests check the Hamming code
table, the frame CRC against zlib and a
bitwise CRC, the conversion codes, the pedestal finalization against NumPy,
a hand-worked matching example, a statistics run and its abort, the error
answers of the indirect window, the bunches in reset, the window of a core
soft reset, the lost count of a frame numbered below the expected one, the
conversion-fault counters per column, and the status registers at quiet
time and in traffic.

For the pedestal statistics, ``gr_model.py --ped FILE --k 10`` prints
NumPy's mean and population standard deviation of a file of charge codes
(one per line, 12-bit weight) and, for exactly ``2^K`` codes, the integer
``ped``, ``rms`` and ``thr`` that the statistics run must write.

Stimulus file
-------------

A stimulus file is plain text with one event per line. Lines that start
with ``#`` are comments. The first two comment lines give the case and the
generator that wrote the file, because the files in ``dv/tests/cases`` are
generated and must not be edited by hand. Every other line starts with a
bunch number and a keyword, followed by fields separated by single spaces::

   <bunch> <keyword> <fields...>

Lines are sorted by bunch. Several lines may share a bunch. Read each line
with ``$fgets``, skip comments, take the bunch and keyword with
``$sscanf(line, "%d %s", bunch, key)``, and then scan the fields with the
format given below. Hexadecimal fields have no ``0x`` prefix. Real fields
are decimal with at most four fractional digits.

Bunch 0 is the bunch that starts at the first rising edge of ``i_clk_bx``
after the testbench releases ``i_rst_n``. Hold ``i_rst_n`` low for at least
eight bunch clocks before that. Bunches 0 and 1 belong to the reset (see
`First bunches after a reset`_). Offsets in nanoseconds count from the rising
edge that starts the bunch (25 ns per bunch).

.. list-table:: Stimulus keywords
   :header-rows: 1
   :widths: 10 22 68

   * - Keyword
     - Fields (``$sscanf``)
     - Meaning
   * - ``build``
     - ``%s``
     - ``cont``. Bunch 0 only.
   * - ``mode``
     - ``%s``
     - ``exact`` or ``lossy`` (see `Comparing frames`_). Bunch 0 only.
   * - ``fcmd``
     - ``%h``
     - 8-bit code on ``i_fcmd``, stable at the rising edge that starts the
       bunch. It is the raw code, so it already carries any deliberate bit
       error. Bunches without a line carry ``00`` (IDLE).
   * - ``disc``
     - ``%d %f %f``
     - channel, start offset, width: a pulse on ``i_disc[channel]``.
   * - ``tot``
     - ``%d %f %d %d %d``
     - channel, start offset, cycles high, cycles low, pulses (the last two
       may be left out and are then 1): a train of pulses on
       ``i_disc[channel]`` whose length is a whole number of core cycles
       (see `Pulses of exact TOT`_).
   * - ``ext``
     - ``%f %f``
     - start offset, width: a pulse on ``i_ext_trig``.
   * - ``gain``
     - ``%h``
     - 64-bit ``i_gain`` from 1 ns after the edge that starts the bunch,
       held until the next ``gain`` line.
   * - ``valid``
     - ``%d``
     - ``i_trig_valid`` level, set like ``gain`` and held.
   * - ``veto``
     - (none)
     - ``i_noise_veto`` high across the falling edge inside this bunch. It
       cancels the previous bunch.
   * - ``throttle``
     - ``%d``
     - ``i_up_throttle`` level from the edge that starts the bunch, held.
   * - ``amdef``
     - ``%d %f %f %f %f``
     - channel, charge, charge delay, time, time delay: the values stored in
       every capture from this bunch on, unless an ``amem`` line overrides
       them.
   * - ``amem``
     - ``%d %f %f %f %f``
     - as ``amdef``, for the capture of this bunch only.
   * - ``wr``
     - ``%h %d %h %d``
     - register address, byte count, value, span: an I2C write.
   * - ``rd``
     - ``%h %d %d``
     - register address, byte count, span: an I2C read checked against the
       model.
   * - ``end``
     - ``%d``
     - drain: the last line. Stop the stimulus here and wait at most this
       many bunches for the remaining frames.

Pulses start and end at least 1 ns away from a bunch edge, so the bunch in
which each pulse is seen never depends on the flops' setup window. The
generators place discriminator pulses 4 ns after the edge and make them
8 ns wide, and never pulse a channel in two adjacent bunches.

A soft reset is a ``wr`` to ``SOFT_RESET`` (address ``03``, value ``01`` for
the bunch domain, ``02`` for the core). The initial reset is the only
``i_rst_n`` pulse.

Pulses of exact TOT
~~~~~~~~~~~~~~~~~~~

A ``tot`` pulse starts at the first rising edge of ``i_clk_core`` after the
offset, plus half a core period, and falls half a core period after the
core edge that ends its last high cycle. Each further pulse of the line
starts half a core period after the core edge that ends its low cycles.
Every edge therefore sits half a core period away from the core edges, and
exactly ``high`` core edges sample the pulse, whatever the phase or the
drift of the core clock. The trigger-primitive cases use ``tot`` lines for
every pulse, so their TOTs are exact.

The model does not know the phase of the core clock, so it takes each
leading edge anywhere within one core period after the offset plus half a
period. A leading edge that may fall inside the tagging window of
``doc/interface.rst``, or within 0.3 ns of it, may take either bunch. The
generators choose offsets from 2 to 16 ns, for which every possible edge
lies at least 1 ns from a bunch edge and every leading edge lies outside the
window on both sides, so its tag is known. The only exceptions are the
pulses that test the window. Offsets 21.2 and 22.6 ns put the leading edge
in the last core period of its bunch or just after it, and ``summary.txt``
lists them as warnings. Offsets 0 and 0.4 ns put it in the first core
period of its bunch.

I2C transactions
~~~~~~~~~~~~~~~~

A ``wr`` line starts a write transaction in its bunch: START, the chip
address with W, the register address and the data bytes, lowest byte first
(byte ``i`` is ``value >> 8i``), then STOP. The START (SDA falling while SCL
is high) lies in the line's bunch, half a bunch after its rising edge. The
master then needs ``24 + 900 (n + 2) + 76`` bunches up to the STOP, and
keeps the bus free for 52 bunches after it. The STOP must come before
``bunch + span``. The generators use a span of
``100 (9 (n + 2) + 4)`` bunches for ``n`` data bytes, which a 400 kHz master
meets, and leave every event that depends on the write outside the span. The
model applies the write at the end of the span.

An ``rd`` line sets the address with a write, sends a repeated START and
reads ``n`` bytes, ending with NACK and STOP within
``100 (9 (n + 3) + 6)`` bunches. The model's expected value is in
``reads.txt``.

Analog memory and comparators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench's analog memory holds one set of values per column and
channel. During each bunch in which ``o_col_sel_en`` is high, it stores into
column ``o_col_sel`` the ``amem`` values of that bunch, or the current
``amdef`` values for channels without an ``amem`` line. It also records
which bunch each column captured, to check the column numbers of the frames
(see below). An erase and a capture of one column in one bunch leave the
captured values.

Stored values are real, in LSB at 12-bit weight. During a run on column
``o_rd_col`` (charge when ``o_rd_time`` is 0, time when it is 1), the
comparator of a channel with stored value ``x`` and delay ``d`` rises
``v + d`` core periods after the core edge at which ``o_ramp_start`` rises,
where ``v = x / 2^(12 - R)``. It falls when ``o_ramp_reset`` next rises. A
value of 4096 or more never fires (``conv_timeout``). A negative value makes
the comparator rise one core period after ``o_ramp_reset`` falls, so it is
already high at ramp start (``conv_stuck``).

The testbench takes ``R`` from ``o_ramp_range`` (``R - 8``), sampled when
``o_ramp_start`` rises, for every run. It fails the run when the pin holds
a code above 4, when the pin changes while ``o_ramp_reset`` is low, and when
``R`` differs from the one the model expects for the column. ``columns.txt``
gives, for every column the model expects to be converted, its capture bunch
and ``R``. The capture bunch of ``o_rd_col`` comes from the capture record.
The unit testbench of ``gr_wilk`` also checks that the pin holds the column's
code in every run and changes only while ``o_ramp_reset`` is high, through
aborts and core soft resets.

The same testbench runs columns in interpolator mode with ``+interp=NAME``.
It stands in for ``gr_fine``. The done bit of a column rises before the
column arrives, during its charge run, or a random number of cycles after
the run ends (up to 3,000), and the bits of the columns not being converted
toggle at random. The store port grants each request with random lost turns,
or every second time as the store does when each read competes with a
write, and answers two cycles after the grant from a table that the
testbench fills for each column with invalid entries and stamps from -32 to
339. A run fails when:

* a stamp read comes before the column's done bit, leaves the drain's
  channel order, or changes before its grant;
* an interpolator column has a time run, or ``o_rd_col_en`` does not fall
  and ``o_rd_time`` does not rise at the edge where its charge run ends;
* a time field, the no-stamp count or the column's no-stamp bit differs from
  the rule of the specification;
* a column takes more cycles than the specification's bound for
  interpolator mode.

.. list-table:: Interpolator runs of ``make test-unit UNIT=wilk``
   :header-rows: 1
   :widths: 24 76

   * - Run
     - What it covers
   * - ``interp_random``, ``interp_random_b``
     - resolutions 8 to 12, masks, comparator faults, one configuration in
       five with the Wilkinson time, then the special cases
   * - ``interp_dr44``
     - the case DR-44 at 8 bits, every comparator firing below count 24,
       every channel hit, columns back to back and completion up to 240
       cycles after each charge run
   * - ``interp_switch``
     - ``TIME_SRC`` changed both ways between queued columns
   * - ``interp_abort``
     - aborts and core soft resets with stamp reads waiting for a grant or
       an answer, then columns in both modes
   * - ``interp_measure``
     - cycles per column at 8 to 12 bits with default ramp counts, every
       comparator at full scale and the drain losing every second turn,
       printed as ``figure interp_cycles_R<r>``
   * - ``interp_measure_wait``
     - the same at 8 bits with each column's done bit rising 200 cycles after
       its charge run ends

The run ``random_state`` of the conversion unit starts ``gr_wilk`` from a
random register state (``+random_state=gr_wilk``). The simulator draws the
random state for every register in the hierarchy below the named module, so
the run control (``gr_wilk_run``, with its stamp reader ``gr_wilk_stamps``),
both capture banks (``gr_wilk_bank``, with their comparator synchronizers)
and the drain (``gr_wilk_drain``) start at random as well. With
``+random_start_check`` the testbench checks before the first clock edge
that every register of the run control, both banks, their first
synchronizers and the drain holds a known value, and fails the run if
any of them is unknown. Without the random start the same check finds 73
groups unknown. The Verilator build starts from zeros, so there the check
only confirms that the registers exist.

The specification guarantees only ``|c - v| <= 1``. The model predicts
``c = floor(v + d)``, which holds when the code is taken from the counter
value of the cycle in which the comparator rose. The generators choose
values for which ``v + d`` is at least 0.2 from an integer at 8, 10 and 12
bits, stay two LSB below full scale, and keep every charge at least two LSB
from its suppression threshold, so the set of kept channels does not depend
on that freedom.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

The models in ``dv/tb`` serve both builds. ``tb_amem``, ``tb_cmp``,
``tb_disc`` and ``tb_i2c_master`` take the parameters ``CHANNELS`` and
``COLUMNS``, which default to the continuous build (64 and 32), and
``tb_i2c_master`` also takes ``BIT_NS``. The train build's testbench is
described in ``doc/verification_train.rst``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Use in another testbench
   * - ``tb_cmp``
     - connect ``i_ramp_range`` to the chip's ``o_ramp_range``; without a
       loaded ``columns.txt`` it scales each run by the pin alone
   * - ``tb_i2c_master``
     - ``ADDRESS`` (7 bits) is the default target and ``BIT_NS`` the bit
       period in ns (2,500 for 400 kHz, 10,000 for 100 kHz). ``write``,
       ``read`` and ``probe`` take a last argument ``chip``, the 7-bit
       address of that transfer, so several chips can share one bus. With
       its third argument set, ``load`` reads a chip index before each line
       of ``reads.txt``, and ``write`` and ``read`` take that index after
       ``chip``.

First bunches after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs ``first_bunch``, ``first_sreset_bunch`` and ``first_sreset_core``
put an accept, a discriminator hit and an I2C START into the first bunch
that the specification lets the logic behind each port take. The testbench
knows that bunch from fixed lengths, because polling ``STATUS.SRESET`` over
I2C resolves only about a thousand bunches.

* After ``i_rst_n`` the two-flop synchronizer holds the bunch domain in
  reset through bunches 0 and 1. Bunch 2 is the first bunch whose fast
  command, hits and I2C START count, and the commands of bunch 1 must be
  ignored.
* After a soft reset the handshake ends at most 12 bunches after the chip
  has seen the STOP. The generator gives the ``SOFT_RESET`` write a span of
  the STOP time plus 8 bunches, for the SCL and SDA synchronizers and the
  spike filter, so the model applies the write there. The first bunch is
  then ``bunch + span + 13``, and no hit lies between the write and it. The
  I2C START follows as soon as the bus free time allows.

Model outputs
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - File
     - Content
   * - ``frames.txt``
     - every expected uplink word from header 0 to the CRC, one per line in
       8-digit hexadecimal, frame after frame, without idle words
   * - ``columns.txt``
     - ``frame capture_bunch R`` for every column word, in frame order
   * - ``events.txt``
     - one line per frame: frame index, event number, accept bunch, target
       bunch, header BCID, capture bunches, word count and flags
   * - ``reads.txt``
     - ``bunch address bytes value mask`` per ``rd`` line, in hexadecimal
       with byte ``i`` of the read in bits ``8i+7:8i``; compare the bits set
       in the mask (see `Counters and status registers`_)
   * - ``tp.txt``
     - the trigger-primitive words: ``group`` and ``counter`` lines, then
       one line per link bunch whose word is not the idle word (see
       `Comparing trigger-primitive words`_)
   * - ``fine.txt``
     - the time fields, headers and interpolator counter bounds that the
       model leaves open (see `Fine time stamps at the top`_)
   * - ``check.txt``
     - ``key value`` lines: ``frames``, ``words``, ``lossy``,
       ``predicted_lost``, ``end``, ``drain``, ``truncated`` (the final
       ``CNT_TRUNCATED``), for a lossy case ``max_lost``, and a line
       ``window first last kind`` for each soft-reset window (see
       `Soft-reset windows`_)
   * - ``summary.txt``
     - frame, column and flag totals, the expected counters, the timing
       estimate, and any warning or note about the stimulus

Comparing frames
~~~~~~~~~~~~~~~~

Frames are compared in order, never by bunch, because when a frame leaves
depends on conversion time. Split the received words into frames by the
header marker and the word count. For each frame:

* header 0, header 1 and the end-of-event word must be equal to the model's;
* in a column word the column number (bits 20:16) is masked, and the column
  must be the one that captured the bunch given in ``columns.txt``; the
  other bits must be equal;
* in a channel word the channel, hit and gain bits must be equal, and the
  charge and time codes must each be within ``2^(12 - R)`` of the model's
  (``R`` from header 0 bits 26:24), except that a time field in
  interpolator mode is compared as under `Expected stamps`_;
* the CRC word must equal zlib's CRC-32 of the words received from header 0
  through the end-of-event word, not the model's CRC, which may differ in
  the column numbers and the last bit of a code.

After ``end`` the testbench waits until it has received ``frames`` frames,
and fails if the drain runs out first or if any further frame arrives.

In a ``lossy`` case (the overflow case and the loss cases) a received frame
may instead be the overflow record of the expected event: four words, the
expected event number, the ``overflow`` flag, and either the expected header
BCID or BCID 0 with ``bcid_unknown``. A frame may also carry ``data_lost``
that the model did not expect and miss some of the expected columns. Such
frames are counted as lost. Every other frame must match, and the lost count
must not exceed ``max_lost``. In the overflow case at least one overflow
record must arrive. In every lossy case a record with ``bcid_unknown`` is a
fault when, at the bunch of its accept, fewer than eight earlier records that
kept their BCID had not started on the uplink, because a stored record
leaves the overflow FIFO at the latest when its frame starts. A stored
record must carry the model's BCID and its ``cmd_error``, ``config_change``
and ``data_lost`` flags. In a lossy case the reads are compared only in
``FREE_COLUMNS``, ``AQ_LEVEL`` and ``TRAIN_PHASE``, and the counters are not
compared.

Soft-reset windows
~~~~~~~~~~~~~~~~~~

Which events a soft reset loses depends on when the chip sees the STOP, how
long the handshake takes and what the core and the uplink hold at that
moment, which the specification bounds but does not fix. The model therefore
gives each soft reset a window, from the STOP of its write on the pins to
the latest end of its handshake: 8 bunches to see the STOP, 12 for the
handshake and, for a bunch soft reset, the longest frame that can be on the
line. The frames of the window are those of every accept taken in it and of
every event queued before it that the timing estimate has not sent 200
bunches before the STOP. Each of them may be sent or lost. The first event
accepted after the window closes it. An event queued behind a throttle that
stays high until the window closes is lost to a bunch soft reset for
certain, and the model drops it from the frames. A window without frames is
exact: its closing frame carries ``soft_reset`` and adds its gap to
``CNT_SRESET_LOST`` by the rule below, and the model compares the counters
as in any case.

``check.txt`` lists each window with frames as ``window first last kind``,
``kind`` being ``bunch`` or ``core``. The receiver then checks:

* a frame of the window that does not arrive is lost only when a later
  frame of the same window, or its closing frame, arrives next, in order,
  with the model's header 0 and header 1;
* the frames that arrive are compared as usual, except ``soft_reset``; after
  a core soft reset a frame of the window may instead arrive cut, with the
  model's headers and length, the model's words up to the first
  ``FILL_WORD``, ``FILL_WORD`` up to the end-of-event word, and an
  end-of-event word with only the truncated bit and the event number;
* ``soft_reset`` is on exactly one frame of the window and its closing
  frame, and when a frame was lost, on the first frame that arrived after
  the last one lost.

The receiver keeps the uplink's lost count itself: from the STOP of each
``SOFT_RESET`` write, every frame adds ``(N - E) mod 2^24``, or ``N`` when
that gap is 2^23 or more, each addition and the sum limited to 65,535, until
the closing frame of the window, or until a frame with ``soft_reset`` where
the reset has no window with frames. ``E`` is one more than the previous
frame's number, 0 after ``i_rst_n``. The frames that start before the
handshake and those after the last lost one add nothing, so the sum depends
neither on when the handshake ends nor on which frame the chip flags. A case with such a window does not compare
``CNT_SRESET_LOST`` and ``CNT_FRAMES`` in ``reads.txt`` from the window on,
nor ``CNT_TRUNCATED`` after a core soft reset. After its last frame the
testbench reads ``CNT_TRUNCATED`` to ``CNT_FRAMES`` instead and expects the
model's ``truncated`` plus the cut frames, the receiver's lost count, and
the frames received since ``i_rst_n``. A write that clears one of these
counters clears the receiver's count as well.

Comparing trigger-primitive words
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tp_rx`` reads ``o_tp_data`` at every falling edge of the bunch clock
and compares the word with ``tp.txt``, in every run. A bunch without a line
must carry the idle word ``8fffffff``, so the runs that leave the link
disabled check that it stays idle. A line reads::

   <link bunch> <described bunch> <count> <word 0> ... <group or ->

A run of link bunches that send data words without sums, one bunch after
another with consecutive BCIDs, is written as one line instead::

   span <first link bunch> <last link bunch> <first described bunch> <first word>

The word seen must equal one of the listed words. Word 0 is what the model
predicts when nothing uncertain happens, and the other words are the only
alternatives that the specification allows. A group ties the choices of
several lines together:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Group
     - Rule
   * - ``same``
     - every line of the group takes the same alternative (a leading edge in
       the tagging window, tagged with either bunch at its bunch edge)
   * - ``window``
     - the lines that take an alternative form one unbroken run of at least
       the group's length (the idle words around a bunch soft reset, the
       error words of a core soft reset)
   * - none
     - each line chooses alone (a mask change in force or not, the number
       of closures a busy cell loses)

A ``counter`` line gives the start bunch of a read, the counter's address
and the bounds of its value. The receiver checks ``CNT_TP_LOST`` and
``CNT_TP_MISSING`` against them when the read completes, with the number of
alternative words taken in the listed groups added to both bounds, and
fails if a listed read never completes. The counter bytes are masked in
``reads.txt`` for that reason.

While ``i_rst_n`` is low the link must send the idle word from the fifth
bunch edge on. After ``i_rst_n`` in traffic the receiver forgets its group
choices, because the stimulus is replayed from bunch 0.

The receiver also measures the latency. For every word that describes a
bunch, the distance from that bunch to the link bunch that sends the word
must equal the latency in force. The receiver works out that latency from
the ``TP_CTRL`` writes and the phase boundaries that the testbench passes
on, without the model. A setting written is loaded at a RESYNC or a run
start and is in force two link bunches later, and the latency returns to 40
at ``i_rst_n``. A word with sums must describe a bunch in which the testbench
drove a leading edge on ``i_disc``, or the neighbouring bunch for an edge in
the tagging window. Every run logs the smallest and largest distance over
all described words and over the words with sums, and the range of latency
in force, for example::

   tb_tp_rx: latency 38 to 38 bunches over 72175 described words, L in force 38 to 38
   tb_tp_rx: latency 38 to 38 bunches from the leading edges of 16971 words with sums

The last line of the receiver gives ``CNT_TP_LOST`` at the last read, the
words with a lost closure and the words that matched no alternative.

Counters and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every case except the lossy ones reads all counters after its last frame
and compares them with the model. The model counts ``CNT_CONV_TIMEOUT``,
``CNT_CONV_STUCK`` and ``CNT_PED_STALE`` when it builds the event, once for
each column that shows the fault, so a read must not come before the last
conversion.

``FREE_COLUMNS`` and ``AQ_LEVEL`` depend on when columns are converted and
returned, which the first run does not model. Their expected values
therefore come from the timing estimate, and the mask keeps them only when
the estimate holds the value constant from 500 bunches before the ``rd``
line to the end of its span. Otherwise ``summary.txt`` notes that the read
is not compared. While running, the column open for capture and the one
waiting for its decision are not free, so with no column held
``FREE_COLUMNS`` reads ``DEPTH - 2``. ``AQ_LEVEL`` counts the queued EVENT
and CONFIG entries, and overflow records add nothing because they are
counted on the last entry. ``TRAIN_PHASE`` reads 0 in the continuous build.

The cases read the three registers where the value is settled: at quiet
time after the last frame (``smoke``, and ``blind`` with ``DEPTH`` 4), once
``CTRL.RUN`` is cleared (``smoke``, where ``FREE_COLUMNS`` reads ``DEPTH``),
and in ``overflow`` while the throttle holds the accept queue full. There seven
events fill the derandomizer, the conversion of the eighth waits for room,
and the matched columns of events 8 to 12 stay held, so ``FREE_COLUMNS``
reads 25 and ``AQ_LEVEL`` reads 15. A RESYNC then puts its CONFIG entry into
the slot kept for it, and ``AQ_LEVEL`` reads 16.

Scope and limits
----------------

The model covers the continuous build: fast-command decoding and counters,
hits with the catch and edge rules, external trigger, validation, masks and
automatic masks, the noise veto, column selection with speculation, blind
bunches, matching with the 9-bit TS and the four-entry head, release, the
header BCID, the event counter and ECR, the accept queue with overflow
records and the overflow FIFO, phase boundaries with their CONFIG snapshot,
``config_change``, soft resets, conversion codes, timeout and stuck flags,
pedestal subtraction and suppression per gain, ``ped_stale``, truncation,
frame words, the CRC, the counters, and ``FREE_COLUMNS``, ``AQ_LEVEL`` and
``TRAIN_PHASE`` where they are settled. It also covers the
indirect window: pedestal table reads and writes, the core counters, the
statistics run with its samples, finalization, aborts and unfilled mask, and
the ``ERROR`` answer.

The trigger-primitive part (``dv/model/gr_tp_model.py``) runs after the
first run and takes from it the BCID of every bunch, the phase boundaries,
the masks in force, the soft resets and the settings written through
indirect target 3. It covers TOTs with their saturation, the offsets, the
``TP_EN`` bits, ``CH_MASK`` and ``AUTOMASK``, the cell map, closures lost in a
full holding queue, the saturating sums, the thresholds, the compression,
the latency with its clamp and its start and change rules, the BCID of the
described bunch, idle and error words, each soft reset and the two
counters. A case fails to generate when a word would depend on more than
one uncertain closure, when a closure falls while a setting is written, or
when ``TP_CTRL`` changes at a boundary other than a RESYNC, because the
bunch in which the chip sees an I2C STOP is known only within 8 bunches.

It runs twice. The first run assumes unlimited queue space and columns
returned at once, and gives the expected frames. The second run adds a
timing estimate of the accept queue, the stream to the core, the conversion
time and the uplink, and reports which events it would lose. In an exact
case both runs must agree, so the case does not depend on timing the model
cannot know.

The model does not cover:

* when frames leave, the idle words between them, the throttle's effect on
  timing and ``o_busy`` (the timing estimate is a guide only);
* the number of stream entries between the accept queue and the core, so it
  cannot say exactly which accepts overflow (the estimate assumes four);
* column numbers, which depend on when the core returns columns;
* which events a soft reset loses and which frame it cuts, for which the
  model gives a window instead (see `Soft-reset windows`_), and the flag
  passed over an overflow record beyond the overflow FIFO;
* when the core serves an indirect access, so ``IND_STATUS.BUSY`` and
  ``NOT_READY`` read as 0 and the cases leave at least 1,000 bunches
  between a command and the read of its result;
* the train build, ``o_cal_pulse``, the power enables, ``o_chip_sat`` and
  the I2C bus itself.

Model assumptions
~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the following one,
and the cases avoid the situations in which it matters.

* ``cmd_error`` goes to the next event accepted after the dropped command.
  The cases accept nothing in a soft-reset handshake that follows a dropped
  command, because the specification then gives the flag to the next kept
  event.
* ``data_lost`` goes to every event whose window covers a blind bunch with a
  valid hit.
* A column's hit bits are its valid hits. An external trigger is taken as a
  level, so a long pulse triggers every bunch it covers.
* A column released by ``gr_l1m`` is free for the selection at the same edge,
  like an erased column.
* An accept that leaves with ``config_change`` takes no column.
* An overflow record beyond the overflow FIFO carries only the ``overflow``
  and ``bcid_unknown`` flags.
* The conversion flags of an event come from every converted channel,
  including channels dropped by suppression or truncation.
* A vetoed bunch is neither committed nor recorded as blind.
* ``i_trig_valid`` is sampled at the edge that ends the bunch, like
  ``i_gain``. The cases hold it high from the bunch before to the bunch
  after, so either edge gives the same result.
* Rate-counter windows start at the last phase boundary.
* A comparator that would fire on the last count (``v + d >= 2^R - 1``) is
  treated as a timeout.
* The core takes statistics samples, counts and CONFIG entries in stream
  order, which the model follows by building each event at its accept. A
  run that fills its last bucket is finalized before the next column.
* Finalization keeps ``nsig`` and the reserved bits of the entry as they
  are at the end of the run, including a value written during the run.
* ``aborted`` is set for every abort, also one by a resolution change.
  Whether ``done`` is set after an abort is not compared.
* The reset values of K, the gain and the channel enable mask are not
  compared; the cases write them before reading them.
* The core counters of timeouts and stuck comparators count a channel once
  per column when its charge run, its time run or both show the fault.
* A soft reset's window ends 20 bunches after the STOP, or 12 after the end
  of the write's span when that is later, plus the longest frame of the
  window for a bunch soft reset. An event counts as sent before the STOP when
  the timing estimate ends its frame 200 bunches before it.
* A core soft reset starts the same handshake as a bunch soft reset, so
  accepts during it are numbered and lost.
* A RESYNC in bunch ``k`` puts a new ``TP_CTRL`` in force in link bunch
  ``k + 2``: it is decoded at the edge that starts ``k + 2``, the shadow
  holds it from that edge, and the word sent in bunch ``k + 2`` follows it.
* A mask change decided with the hits of bunch ``k`` may apply or not to a
  closure made from 1.5 to 6.5 bunch periods after the start of bunch
  ``k``, and applies to every later one. After a write or a soft reset the
  window opens 300 bunches earlier and, for a soft reset, closes 12 bunches
  later, because the model places those at the end of the write's span.
* A closure is made half a core period plus its TOT after its leading
  edge. A cell serves a channel that is alone in it once per core cycle. In
  a busy cell a channel's closure may be lost only if two earlier closures
  of that channel came within the cell's channel count plus 16 core cycles,
  and the cell loses at least the closures beyond two per channel less one
  per core cycle of the burst. The loss must then fall into one bunch with
  one energy, and every count between the bounds is accepted.
* After a bunch soft reset the link may send the idle word from the STOP
  on the pins ``s`` to ``s + 21 + L + 1``, in one run of at least ``L + 3``
  words. After a core soft reset the described bunches from ``s - F - 1`` to
  ``s + 20`` may be error words, in one run of at least ``F - 1``. Both
  bounds take 8 bunches for the chip to see the STOP and 12 for the
  handshake.

Test plan
---------

Every case runs on ``gr_cont_top`` with a fixed seed. The generator checks
each case against its intent (frame count, flags, counters) and fails if the
timing estimate and the ideal run disagree in an exact case.

.. list-table::
   :header-rows: 1
   :widths: 16 52 20 12

   * - Test
     - What it covers
     - Stimulus generator
     - Status
   * - ``smoke``
     - a few accepts, window 0, latency 4, an empty event, resolution 12,
       the status registers at quiet time and after the run stops
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``latency_1``
     - latency 1, accepts with and without a column
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``latency_128``
     - latency 128, with hits between target and accept
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``latency_255``
     - latency 255
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``window_3``
     - window 3, four columns per event with offsets 3 to 0, and three of four
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``overlap``
     - accepts in consecutive bunches with overlapping windows; each column
       goes to the earliest accept
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``bcid_wrap``
     - an event across the 4,096 wrap with ``BC0_OFFSET`` 4000, a target
       before the wrap, a BC0 and an ACCEPT_BC0 inside the latency
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``resync_latency``
     - RESYNC between target and accept, header BCID from the pre-jump value
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``veto``
     - veto in the same bunch as a new hit, and a veto alone
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``blind``
     - depth 4, blind bunches with hits, ``data_lost``, ``CNT_BLIND``,
       ``FREE_COLUMNS`` at depth 4
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``overflow``
     - throttle held until the accept queue overflows, overflow records with
       and without the overflow FIFO, ``FREE_COLUMNS`` and ``AQ_LEVEL`` read
       with the queue held full, before and after a RESYNC adds its CONFIG
       entry (lossy)
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``overflow_drain``
     - an accept every 4 to 20 bunches at 8 bits and latency 4 for 3,000
       bunches, 70 % with a hit, throttle bursts and dropped IDLE codes, so
       that the overflow FIFO is used again while records beyond it wait
       (lossy)
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fcmd_errors``
     - single errors in every bit of ACCEPT and in BC0, a reserved command,
       double errors on IDLE and on ACCEPT, ``cmd_error``
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fcmd_error_sreset``
     - a dropped ACCEPT before a bunch soft reset, a reset of both domains
       and a core soft reset, and dropped codes at seven points of bunch
       soft-reset handshakes: ``cmd_error`` on the first event after each
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``cmp_errors``
     - comparators that never fire and comparators stuck high, on charge and
       time, with and without a hit, two faulty columns in one event and
       several faulty channels in one column, a faulty channel masked in
       ``CH_MASK`` and one cut by truncation; the fault counters count
       columns
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``resolution``
     - resolution written in traffic and taken at the next RESYNC, 12 then 8
       then 10 bits, then three changes with events queued on both sides of
       the RESYNC, checked on ``o_ramp_range`` run by run
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``truncation``
     - limits 100, 70 (a column word kept with no channel) and 2 (clamped
       to 4)
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``suppression``
     - subtraction and suppression on and off per gain, pedestal table
       writes, ``ped_stale``, two columns of one event that use the stale
       entry and count twice in ``CNT_PED_STALE``
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``trigger``
     - external trigger, validation level, channel mask in trigger and
       conversion
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``sreset_bunch``
     - bunch soft reset with hits pending, ``soft_reset`` on the next frame
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``sreset_core``
     - core soft reset between events, ``soft_reset`` on the next frame
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``ped_stats``
     - statistics run over 16 events at 10 bits with four channels outside
       the mask, status, unfilled mask, entries and core counters read back,
       then subtraction and suppression with the measured thresholds
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``stats_abort``
     - a run aborted by a resolution change with half the buckets full, then
       a high-gain run stopped by the abort bit
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``stats_table_write``
     - table writes inside and outside the mask during a high-gain run, and
       an unknown target answering ``ERROR``
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``stats_k10``
     - a run over 1,024 events at 12 bits with rms from 0.5 to 20 LSB,
       compared with NumPy (generated into ``build/``)
     - ``gen_cases.py --case stats_k10``
     - plusargs run (outside CI)
   * - ``first_bunch``
     - fast commands in the last bunch in reset and the first bunch out of
       it, a hit and an I2C START in that bunch
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``first_sreset_bunch``, ``first_sreset_core``
     - accept and hit in the first bunch after each soft reset in a run, and
       an I2C START once the bus is free
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``sreset_bunch_accepts``
     - bunch soft reset with an accept in every bunch from two bunches
       before the STOP to 20 bunches after the latest end of the handshake:
       the events lost, ``soft_reset`` on the first frame after them, and
       ``CNT_SRESET_LOST`` and ``CNT_FRAMES`` against the frames received
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``sreset_core_accepts``
     - the same with a core soft reset, one event with a column on the line
       and one in conversion when it lands: the frame on the line cut, events
       queued before the handshake and sent after it without the flag
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``sreset_ecr_accepts``
     - the same with an ECR in place of the accept 10 bunches after the
       STOP, so that the frame after the lost events is numbered below the
       expected one
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``ecr_sreset``
     - events queued behind the throttle, an ECR and more events lost to a
       bunch soft reset, so that the frame after them is numbered below the
       expected one and adds its own number to ``CNT_SRESET_LOST``; an ECR
       before a core soft reset that loses nothing, and an ECR with no soft
       reset pending, which add nothing
     - ``gen_cases.py``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``loss_short``
     - 50,000 bunches of the loss case (lossy)
     - ``gen_loss.py --bunches 50000``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``loss_long``
     - 10-bit conversion, latency 128, one bunch in ten with a hit, 100 kHz
       Poisson accepts each matching a stored column, 2 million bunches
       (lossy, generated into ``build/``), every hit a pulse of random TOT
       with the trigger-primitive link enabled at latency 40, so no closure
       may be lost and every link word must match
     - ``gen_loss.py``
     - ``make loss`` (outside CI)
   * - ``loss_long_interp``
     - the same with the interpolator selected, each channel quiet for 55
       bunches after a hit, every hit channel word stamped within one unit
       of the model (see `Loss target and conversion time`_)
     - ``gen_loss.py --time-src interp``
     - ``make loss`` (outside CI)
   * - ``loss_long_auto``
     - the same load as ``loss_long`` in AUTO, with both charge samples of
       every cell, a quarter of the hits past the high gain's full scale and
       ``SWITCH`` at 0xB40, every frame not lost compared whole and
       ``CNT_GAIN_LOW`` read within the model's bounds
     - ``gen_loss.py --gain auto``
     - ``make loss`` (outside CI)

The testbench also runs these cases with extra plusargs: ``throttle``
(random throttle on the overlap case), ``reset_traffic`` (``i_rst_n`` pulled
while a frame is on the line, registers read right after), ``random_start``
(the design started from random register state) and register reads right
after each soft reset in ``sreset_bunch`` and ``sreset_core``.

Every run checks every word of ``o_tp_data`` and ends by reading
``CNT_TP_LOST`` and ``CNT_TP_MISSING`` with the other counters. The runs
above leave the link disabled, so they check the idle word. The
trigger-primitive runs below come from ``gen_tp_cases.py`` and enable the
link with a ``TP_CTRL`` write taken at a RESYNC.

.. list-table::
   :header-rows: 1
   :widths: 16 52 20 12

   * - Run
     - What it covers
     - Case and plusargs
     - Status
   * - ``tp_random``
     - about 4,500 random pulses over 4,000 bunches (TOT 1 to 400, so some
       saturate) with accepts every 300 bunches at latency 20, offsets,
       ``TP_EN`` clear, a channel moved to another cell and a cell
       threshold, written from the first bunch after ``i_rst_n`` with a
       pulse in that bunch, and one setting read back
     - ``tp_random``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_reset_traffic``
     - ``i_rst_n`` pulled in the random traffic, then the whole case again
     - ``tp_random``, ``+reset_at``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_drift``
     - the random traffic with the core clock 250 ppm slow
     - ``tp_random``, ``+core_ppm``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_energy``
     - TOT 255, 256, 300 and 700 (the channel waits for the fall), offsets
       above, at and below the TOT, the sums of the compression table up to
       4,080, a cell threshold just missed and just met, and sixteen
       leading edges inside the tagging window, eight before a bunch edge
       and eight after one, checked against either bunch
     - ``tp_energy``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_loss``
     - a lone channel closing four times in eight core cycles (nothing
       lost), a burst of all 64 channels in one bunch once and twice
       (nothing lost), and every channel of cell 0 closing three times in
       five core cycles (11 to 16 closures lost, counted and flagged)
     - ``tp_loss``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_one_cell``
     - every channel mapped to cell 0, a burst of all 64 channels through
       one cell, sums of 8,191 and 8,192, and two closures per channel
       saturating the sum at 16,383
     - ``tp_one_cell``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_latency``
     - latency written as 0 (clamped to 38), then 63, 50, the link disabled,
       and enabled again at 38, each at a RESYNC, with sparse traffic, a
       BC0 and a RESYNC inside the latency and accepts at latency 12
     - ``tp_latency``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_mask``
     - ``TP_EN`` clear in traffic, an automatic mask taking effect after
       the 17th hit of a window, and ``CH_MASK`` taken at a RESYNC with
       closures inside the window in which either mask may apply
     - ``tp_mask``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_sreset_bunch``, ``tp_sreset_core``
     - each soft reset alone in random traffic with accepts before and
       after, a pulse in the first bunch after the handshake and a setting
       written as soon as the bus is free
     - ``tp_sreset_bunch``, ``tp_sreset_core``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_min_latency``
     - latency written as 0 (clamped to 38) in random traffic with
       accepts, a bunch soft reset and then a core soft reset, each with a
       pulse in the first bunch after it, and ``i_rst_n`` pulled after both,
       then the whole case again
     - ``tp_min_latency``, ``+reset_at``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``tp_burst``
     - one closure from every channel in one bunch with the default map:
       all in the same core cycle at TOT 1, 5, 30 and 255, the channels of
       a cell a cycle or more apart, and at random offsets and TOTs, with
       ``CNT_TP_LOST`` read back as 0
     - ``tp_burst``
     - passes, ``make test-unit UNIT=cont_top``

The train build's tests, its model and its test plan are described in
``doc/verification_train.rst``.


Trigger-primitive sums unit
---------------------------

The unit testbench of ``gr_tp`` (``dv/units/tp``) drives the unit's ports
and runs a cycle model in SystemVerilog (``tp_model.sv``) in lockstep. At
every core clock edge the testbench samples the inputs as the unit does,
steps the model and compares the outputs that the model expects at that
edge. The model follows the core-cycle pipeline table of ``gr_tp`` in
``doc/architecture.rst``. Its latencies are the constant ``LATENCY`` in
``tb_tp.sv``, so a change of the table is a change of that constant.

Run the unit with:

.. code-block:: sh

   make test-unit UNIT=tp
   make test-unit UNIT=tp RUNS=lost

A run takes one to three seconds. The plusargs are ``+test=NAME``,
``+ratio=R`` (core cycles per bunch step, 9.6 by default) and
``+bunches=N`` (length of the random runs, 1,200 by default).

Stimulus
~~~~~~~~

Each ``i_disc`` bit changes a quarter of a core period after a clock edge,
so the first synchronizer flop samples a pulse that rises after edge ``a``
and falls after edge ``b`` high at exactly ``b - a`` edges, and that number
is the pulse's TOT. ``i_ts`` steps by one at edges drawn from the ratio, 9
or 10 cycles apart at 9.6. ``i_mask``, the resets and the settings requests
change just after an edge. One request is outstanding at a time, as from the
indirect window.

Checks
~~~~~~

The testbench compares:

* every write (``o_res_slot`` and the whole entry: tag, error bit and the
  four codes) at the edge the model gives, and no write at any other edge;
* ``o_cnt_lost`` at every edge, including those of a core soft reset,
  through which the pending count drains;
* every answer of the settings window at its edge (a read or an error two
  edges after the request, a write one edge after the step that loads it);
* no write and no answer while ``i_rst_n`` is low.

Two checks do not use the model. After a reset the testbench counts the
steps of ``i_ts``. Each step after the 35th must give exactly one write
before the next step, and no slot may be written twice within 64 steps. The
model also flags any closure that it would add into a bunch at or after the
step that finalizes that bunch, so a run fails if its stimulus leaves the
range of the specification's finalization age.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Run
     - Stimulus
     - Result
   * - ``random``
     - 1,200 bunches of random pulses (TOT 1 to 12, some up to 60, a few
       of 200 to 320), random offsets, ``TP_EN`` bits, thresholds and mask
       bits; in the second half 60 % of the channels in cell 0 and bursts of
       short pulses, so that closures are lost
     - passes
   * - ``random_drift``
     - the same over 1,600 bunches with 9.45 core cycles per step
     - passes
   * - ``saturate``
     - TOT 254, 255, 256, 300 and 700, each followed by pulses right after
       the fall, pulses high across ``i_rst_n`` and a core soft reset
     - passes
   * - ``offsets``
     - offsets from 0 to 255 and TOT at, one above and one below them
     - passes
   * - ``enable_mask``
     - ``TP_EN`` cleared on a third of the channels, mask bits changing
       between and during pulses, ``TP_EN`` rewritten in traffic
     - passes
   * - ``one_cell``
     - every channel mapped to one cell, a pulse from each channel rising
       at the same edge, then 64 pulses of TOT 255 or more rising at the end
       of a bunch, which close at the same edge, for each cell in turn
     - passes, the last add of a bunch lands 7 edges before the step that
       finalizes it
   * - ``lost``
     - back-to-back pulses of TOT 1 on one channel, alone and while the rest
       of its cell closes, closures of energy 0 in a busy cell, and every
       channel in one cell with several channels closing fast
     - passes
   * - ``lost_flood``
     - every channel in one cell closing at every other edge for 2,600
       edges, so that about 80,000 closures are lost and the pending lost
       count reaches its limit of 65,535, then the drain
     - passes
   * - ``sum_saturate``
     - every channel in one cell with a threshold of 16,383, sums of 16,382,
       16,383, 16,384 and 16,704 in one bunch
     - passes
   * - ``thresholds``
     - thresholds 100, 1, 4,000 and 0, sums one below, at and one above
       them, then 16,383 minus the cell number
     - passes
   * - ``compress``
     - sums of every exponent, the boundary values of the compression table
       and 4,095 to 16,320 with every channel in one cell
     - passes
   * - ``settings``
     - read of every index after ``i_rst_n``, random writes with bits above
       the fields, read back, ERROR reads and writes (indices 68, 69, 100,
       127, 2,048, 4,095), traffic under the new settings, and writes of an
       offset, a threshold, a ``TP_EN`` bit and a cell while closures and
       finalizations go on at every edge
     - passes
   * - ``sreset``
     - eight resets of 1 to 40 cycles in traffic (the sixth is ``i_rst_n``,
       the others core soft resets) with pulses high across them, closures
       lost just ahead of every other reset so that ``o_cnt_lost`` still
       pulses in it, a pulse rising and a read or write sampled at the first
       edge after each reset, and three writes dropped by a core soft reset
       while they wait for their step
     - passes
   * - ``random_state``
     - ``sreset`` with every register of ``gr_tp`` started from a random
       value
     - passes

The results are those of ``make test-unit UNIT=tp``. Every run also passes
in Verilator, as ``make coverage`` runs them.

Limits
~~~~~~

* ``i_ts`` steps by one only. A jump of the bunch count is not driven.
* The ratios run are 9.6 and 9.45 core cycles per step. The case of 64
  pulses of TOT 255 in one cell runs at 9.6 only. Run by hand at 9.3 and
  9.0 cycles per step, the model flags closures of that case that arrive
  after their bunch is finalized, because the finalization age then covers
  less than the longest TOT and a full round-robin wait.
* Requests reach ``gr_tp`` with target 3 only, as the core routes them.
* The model takes its cycle timing from the pipeline table, not from the
  specification, which fixes no latency inside ``gr_tp``. The limit of the
  pending lost count and the order of its steps are not in that table. The
  model takes a limit of 65,535 and, at each edge, takes one pulse from the
  count before it adds the new losses and clips the sum.


Configuration unit
------------------

The unit testbench of ``gr_cfg`` (``dv/units/cfg``) drives the I2C bus with
a master model and keeps its own model of the register map of
``doc/interface.rst``. One environment (``tb_cfg_env.sv``) runs both builds,
as ``tb_cfg_cont`` and ``tb_cfg_train``. Every byte read is compared with
the model. A counter or a status field is compared with the values it held
within the fetch window of its byte, and the bunch shadows and the core
snapshot are compared at every bunch edge with the register values taken at
the last load.

Run the unit with:

.. code-block:: sh

   make test-unit UNIT=cfg
   make test-unit UNIT=cfg RUNS=cont_fine,train_fine

The model holds the registers of the fine time stamps as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Model
   * - ``FINE_CTRL``
     - RW, bit 0 only, reset 0. ``TIME_SRC`` enters ``core_cfg_t.time_src``
       at the next load of the core snapshot, as the resolution does, and
       never between loads
   * - ``STATUS.FINE_LOCK``
     - ``i_status_fine_lock``, matched against the levels the input held
       around the fetch of the byte
   * - ``CNT_FINE_BAD_TAPS``, ``CNT_FINE_NO_STAMP``, ``CNT_FINE_NO_BUNCH``,
       ``CNT_FINE_LOCK_LOSS``
     - the sums of the steps on ``i_cnt_fine``, saturating at 65,535 and
       cleared by a write to either byte
   * - all of these in the train build
     - read 0, a write to ``FINE_CTRL`` is ignored and the snapshot carries
       ``TIME_SRC`` 0

The fine steps are drawn up to 10 per bunch clock, the most that the core
makes at 384 MHz against 40 MHz. The train build is driven with the same lock
level and steps as the continuous build, so its reads of 0 check the
registers, not a tied input. The access, reset and counter tests of every
run take the new registers from the map, so the random writes to unmapped
addresses no longer reach 0x3C in the continuous build.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Run
     - Stimulus
     - Result
   * - ``cont_all``, ``train_all``
     - every test of the testbench in turn, the fine test last
     - passes
   * - ``cont_counters``, ``train_counters``
     - 200 and 120 random reads and clears of the counters while every
       count input, the lock level and the status inputs change
     - passes
   * - ``cont_spikes``, ``train_spikes``
     - spikes under 50 ns on SCL and SDA during writes, boundaries and soft
       resets
     - passes
   * - ``cont_boundary``
     - boundaries inside multi-byte writes
     - passes
   * - ``train_indirect``
     - the indirect window, with the core in reset and a command while busy
     - passes
   * - ``cont_upset``, ``train_upset``
     - single upsets in every bit of every triplicated register, field and
       shadow of the build (618 in the continuous build, 617 in the train
       build, whose core snapshot leaves out ``TIME_SRC``), each copy's
       width checked against the build's
     - passes
   * - ``cont_gain``, ``train_gain``
     - ``GAIN_CTRL`` in every mode, a boundary inside a write over it, its
       reserved bits reading 0, the mode and level in the core snapshot
       checked every bunch clock, and ``CNT_GAIN_LOW`` at up to 10 (train
       77) counts per bunch clock up to saturation, cleared by either byte,
       through both soft resets and in traffic
     - passes
   * - ``cont_random_start``, ``train_random_start``
     - every test from a random register state
     - passes
   * - ``cont_settle``, ``train_settle``
     - the train settings at a boundary only
     - passes
   * - ``cont_fine``, ``train_fine``
     - the lock level held and toggled during reads, 10 counts per bunch
       clock into every fine counter up to saturation, a clear of each
       counter by one byte and counts in traffic, ``FINE_CTRL`` writes that
       change ``TIME_SRC`` followed by a boundary, and boundaries inside a
       write over ``FINE_CTRL``
     - passes

Every run also passes in Verilator. The upset test reaches the register
fields by their index in ``gr_cfg_regs`` and ``GAIN_CTRL`` through its own
triplicated register, so it covers ``FINE_CTRL`` through the core snapshot
only.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Counted when
   * - ``fine_ctrl_boundary``
     - a load changes ``TIME_SRC`` in the core snapshot
   * - ``fine_counter_saturated``
     - a fine counter reads 65,535
   * - ``fine_lock_high``, ``fine_lock_low``
     - ``STATUS`` is read with ``FINE_LOCK`` at 1 or 0 (continuous build)
   * - ``fine_train_zero``
     - a fine register reads 0 in the train build while the lock is high or
       the counts run


Readback signatures in the configuration unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_cfg_sig.sv``, included by the environment, models the register
walker, both compares with their suspension, resumption and epochs, the
shadow check, the status bits and the five counters. It takes each written
byte at the edge where the target raises its ACK, and a STOP six bunch
clocks (eight in the continuous build) after the master's, as the target
sees it behind its filter. ``REG_CRC`` is compared with zlib's CRC-32 of the
40-byte image as reads return it, and the testbench drives the table
messages of ``gr_xdom`` itself. The upset runs of both builds also read
``CNT_SEU_REG`` and ``CNT_SEU_SHADOW`` after every upset and expect one
count on the counter of its group.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - What they check
   * - ``cont_sig_crc``, ``train_sig_crc``
     - the image and its CRC, the pass length, polls without a gap and the
       discard rule
   * - ``cont_sig_compare``, ``train_sig_compare``
     - both compares, a single wrong pass, two equal wrong passes, the
       reference written after a change, results of an old epoch
   * - ``cont_sig_shadow``, ``train_sig_shadow``
     - the shadow check and its window, two upsets in one bunch clock,
       upsets in consecutive clocks, and an upset 1.5 ns before an edge
   * - ``cont_sig_status``, ``train_sig_status``
     - clearing the status bits, latched reads, counter clears, the
       saturation of the five counters, and ``i_rst_n`` in mid-pass with a
       write in the first bunch clock after it

The order of a status set and a clear in the same bunch clock cannot be
told from the bus, so the runs show only that one bunch clock separates
the two outcomes.

The runs also check every step of the five counters against the model,
the upset counts in exactly the third bunch clock after the upset and the
other three within two edges, a pass discarded by an ACK one bunch clock
before, in and after its last bunch clock, and that writing an enable bit
that is already set neither resumes a compare nor restarts the table pass.
Three figures are printed and checked against the specification's bounds
in both builds:

* the register pass, 40 bunch clocks as the only length that the pass
  counts read over long spans allow (``*_sig_crc``);
* a double upset of ``BC0_OFFSET`` at eight positions of the walker to
  ``REG_CRC_ERR``, watched every bunch clock, 96 bunch clocks typical and
  114 at worst against 120 (``*_sig_compare``);
* a double upset of a shadow bit at three points of the bunch period to
  ``SHADOW_ERR``, 2 bunch clocks against 3 (``*_sig_shadow``).

A read takes its value two edges after the testbench's estimate, so the
runs measure that lag from single upsets first and correct the figures by
it. Each counter is driven into saturation from 0xFFFD, loaded by a force
on its register, by 4 to 12 real events. The cover points of the unit are
these:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Counted when
   * - ``sig_reg_fault``, ``sig_tab_fault``, ``sig_shadow_fault``
     - a declared fault of each kind is read with its status bit and count
   * - ``sig_reg_single_bad``, ``sig_tab_single_bad``
     - a single wrong register pass or table result between right ones
       declares nothing
   * - ``sig_reg_discard``
     - a written byte discards a register pass
   * - ``sig_reg_resume``, ``sig_tab_resume``
     - a compare suspended by a change resumes at the end of a reference
       write
   * - ``sig_tab_stale_epoch``
     - a table result of the previous epoch arrives after a restart, loads
       ``TAB_CRC`` and is not compared
   * - ``sig_sat_seu_reg``, ``sig_sat_seu_shadow``, ``sig_sat_shadow_err``,
       ``sig_sat_reg_crc_err``, ``sig_sat_tab_crc_err``
     - each counter is driven past 65,535 and reads 65,535
   * - ``sig_reset_mid_pass``
     - ``i_rst_n`` falls in mid register pass

Table signature unit
--------------------

The testbench of ``gr_tabcrc`` (``dv/units/tabcrc``) runs the walker with
the real ``gr_ped`` and, beside it, a second ``gr_ped`` without the scan on
the same stimulus, whose outputs must match the first in every cycle, so
the scan never delays the stream, a finalization, an indirect access or the
default fill. A model stands for the settings scan of ``gr_tp`` (continuous
build) and for the crossing side. Every result is compared with the CRC of
the model's image (1,160 and 576 bytes), and the runs check the idle pass
length (1,166 to 1,167 and 582 to 583 core cycles against 1,200 and 620),
one result per pass, the restart by each covered write, by a core soft
reset and by a new epoch, a report before a result, and the epoch of each
result. The runs are ``cont_all``, ``train_all``, ``cont_traffic``,
``train_traffic`` and ``cont_resets``.

Every served scan entry must equal the table, a pass must ask for entry 0
after every reset or restart and for the next entry otherwise, every write
report must follow a write, and a scan request may wait only while another
user holds the table port. A report already offered to the crossing is
held, so a write made while it waits gives a second report after it, and
the testbench accepts a report when a write came after the previous report
was first offered. The runs also time each pass under the heaviest load
the unit can see, columns back to back at one entry per cycle with no ramp
time, a statistics run over every channel and its finalization. The
longest such pass took 8,580 core cycles in the continuous build and 2,736
in the train build, a load that the chip never reaches, because its stream
leaves the port free for most of each column period. The cover points of
the unit are these:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Counted when
   * - ``tab_wait_stream``, ``tab_wait_stats``, ``tab_wait_indirect``,
       ``tab_wait_fill``
     - a scan request waits a cycle behind the stream, a statistics
       finalization, an indirect access or the default fill
   * - ``tab_sreset_mid_pass``, ``tab_reset_mid_pass``
     - a core soft reset or ``i_rst_n`` falls in mid-pass
   * - ``tab_restart_in_flight``
     - a new epoch arrives while a result is offered to the crossing
   * - ``tab_report_before_result``
     - a write report waits when a pass ends, and goes first
   * - ``tab_reports_merged``
     - several writes wait together and give one report

The settings scan of ``gr_tp`` is a registered read of its flops, so it
never waits and has no cover point of its own. The ``tp`` runs check
``o_scan_data`` at every index in every cycle against what a read of
target 3 returns, and the ``o_table_write`` pulse at the edge after each
write loads, with the cover points ``settings writes with o_table_write``
and ``settings scans at a write``. The ``ped`` runs drive scan requests and
check each answer against the table, no answer without a request or in
reset, one write pulse per entry written and an answer after each cycle
with the port free. The ``xdom`` runs check the table messages in order,
one bunch pulse per message, the data held between messages, messages
kept through both soft resets (``tab_msg_across_core_sreset`` and
``tab_msg_across_bx_sreset``) and dropped only by ``i_rst_n``, and the
restart level.

Crossings unit
--------------

``tb_xdom`` (``dv/units/xdom``, see Verification in ``doc/crossings.rst``)
drives the column-message FIFO as ``gr_colmgr`` and ``gr_fine`` use it. The
writer offers a message every bunch clock while ``o_bx_srst_n`` is high,
with the bunch count in ``ts`` and a random column and valid bit, and holds
it until it is taken. The reader is always ready. A scoreboard compares
every message read with those written, in order, and drops the messages
still in the FIFO at a core clear or at ``i_rst_n``.

The checks are:

* no message is taken, and ``o_fmsg_w_ready`` is low, while the bunch side
  is in reset, quiesced or cleared, or ``o_core_srst_n`` is low;
* ``o_fmsg_w_ready`` is high at every other bunch edge where
  ``o_core_in_reset`` is low, and every message is read before the next
  bunch edge;
* ``o_fmsg_r_valid`` is low while the core side is in reset or clear;
* the message offered in the first cycle after every soft reset and after
  ``i_rst_n`` is taken.

The second check needs a core clock at least five times faster than the
bunch clock. With a slower core clock the FIFO can fill, so the writer then
offers a message only while ``o_fmsg_w_ready`` is high.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Run
     - Stimulus
     - Result
   * - ``fmsg_soft_12``
     - 30,000 bunch cycles of traffic with bunch, core and combined soft
       resets and no ``i_rst_n`` after the first
     - passes
   * - ``fmsg_jitter_13``
     - the same with 300 ps of core clock jitter and ``i_rst_n`` three times
     - passes
   * - ``fmsg_slow_core_14``
     - the same with a 27.3 ns core clock, so that messages are in the FIFO
       when it is cleared
     - fails, see below
   * - the runs of ``doc/crossings.rst``
     - the same FIFO traffic in every run
     - ``close_6``, ``slow_core_7``, ``random_state_9`` and ``race_11``
       fail, see below; the others pass

Where two core periods are longer than one bunch period, ``o_core_srst_n``
is still low at the first bunch edge after the bunch side leaves
``i_rst_n``. ``o_fmsg_w_ready`` is high at that edge and
the message offered is taken, although ``doc/crossings.rst`` stops the bunch
side while the core is in reset. The FIFO then fills, and the message
offered when ``o_core_in_reset`` falls is refused. At 384 MHz against
40 MHz the core leaves reset before the next bunch edge, so the runs at that
ratio pass. The failing runs are listed in ``dv/known_issues.txt``.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Counted when
   * - ``fmsg_never_full``
     - ``o_fmsg_w_ready`` is checked high at a bunch edge
   * - ``fmsg_cleared_in_handshake``
     - a core clear drops messages still in the FIFO
   * - ``fmsg_first_write_bx_sreset``, ``fmsg_first_write_core_sreset``
     - a message is taken in the first cycle after a bunch or a core soft
       reset
   * - ``fmsg_first_write_hard_reset``
     - a message is taken in the first cycle after ``i_rst_n``


Fine time stamp unit
--------------------

The unit testbench of ``gr_fine`` (``dv/units/fine``) plays the interpolator
of the analog half, with its DLL skew, bubbles, ready lines, clears and lost
edges, and sends the column messages and stamp reads of the core. A model in
SystemVerilog (``fine_model.sv``) decodes each tap pattern and gives every
hit its time, the bunches it takes and whether it is counted in
``CNT_FINE_NO_BUNCH``. Where the specification leaves the outcome open, the
model follows every choice and accepts only what one of them gives: a read
in the cycle that may be ``F + 1`` after a lock fall, an edge latched from a
lock rise to the sixth rising core edge after it (the fifth after a core
soft reset), a placement that a reset may cut off, and a candidate whose
reference or message may arrive after the placement. Stamps are compared
exactly. The DLL skew stays within the limit of 6 units in every run. The
32 taps are unequal: each run draws their offsets once from its seed, each
within one unit of its place and later than the tap before, and the model
decodes with the same taps. Every decoded time must also lie within one
unit of the phase that equal taps would give, or two with a bubble.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Run
     - Stimulus
     - Result
   * - ``random``, ``random_state``
     - 800 bunches of random hits with bubbles, bad patterns, blind and
       silent bunches and bursts, the second from a random start state
     - passes
   * - ``edge_both_sides``
     - every hit within 40 units of a reference, a DLL skew of 5 to 6
       units and bubbles on hits and references
     - passes
   * - ``burst_guard``
     - a burst on every channel inside the guard in three bunches, with no
       other hit, while the drain reads back to back
     - passes, see `Bounds of the fine time stamps`_
   * - ``drain_back_to_back``
     - six such bursts, each led by guard hits on 12 channels two bunches
       before it, while the drain reads back to back
     - passes, see `Bounds of the fine time stamps`_
   * - ``clear_edge``, ``full_reg``
     - edges at the end of a clear, and second edges on full registers
     - passes
   * - ``lock_loss``
     - four lock losses of 4 to 300 cycles, with an edge on every channel
       just before each fall, across the relock window and in the two
       bunches after it
     - passes
   * - ``blind_bunches``, ``column_reuse``, ``bubbles``
     - blind and silent bunches, columns reopened early, and a sweep of the
       bubble position with missing references
     - passes
   * - ``sreset``
     - four core soft resets with edges across the release and after the
       discard window, the bunches after the window accepted
     - passes
   * - ``overload``
     - bursts on every channel in 15 % of 400 bunches, about twice the load
       limit, with drains back to back
     - passes, completion at most 48 bunches behind the bunch count

The overload run checks that every written stamp is right, that no
assertion fires, and that every column is complete within the write-queue
drain (24 cycles) of the bunch count reaching its bunch plus 48.

Bounds of the fine time stamps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench binds a probe to the write port of ``gr_fine_store``
(``fine_write_probe.sv``) and matches every write to the hit read before it
whose stamp it carries. The edge to write of a hit is the number of core
cycles from the cycle of its latch to the edge that takes its write into
the store. The read age is counted from the cycle of the latch to three
cycles after the register's select. Every run prints its worst
edge to write and its worst read age. A run without a lock loss or a core
soft reset fails when a write matches no hit.

Run the two unit runs that load the store port most, and the top-level run
``fine_contention``, and compare their figures with the bounds of 320
cycles from an edge to its write and 480 cycles of read age:

.. code-block:: text

   make fine-bounds

The target fails when a run fails, when a figure is missing from its log or
when a figure is above its bound. In both runs every bunch that takes a
burst's stamps is accepted and kept a column, and the drain reads every
channel of its columns with no gap. Accepts of 20 % or 30 % of the other
bunches keep completed columns queued, so the drain wants the port in about
98 % of the cycles from a burst's first edge to its completion, and the
writes get one turn in two. These choices make the figures worst:

* A burst inside the guard gives two writes per hit, so 128 writes pass
  the port at one in two cycles after the first hits are placed.
* In ``drain_back_to_back`` the 24 writes of the lead hits are still
  queued when the burst arrives, so the burst's last write comes about 48
  cycles later. The 152 writes stay below the load limit of 4.8 writes per
  bunch clock over 32 bunches (153.6). Lead hits one bunch before the burst
  leave registers full, so the burst loses edges and the figures drop.
* Reads pause while the queues are full, so the read age grows with the
  writes waiting ahead of the burst.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Run
     - Edge to write, worst
     - Read age, worst
     - Bound
   * - ``burst_guard``
     - 273 cycles
     - 212 cycles
     - 320 and 480 cycles
   * - ``drain_back_to_back``
     - 303 cycles
     - 236 cycles
     - 320 and 480 cycles

Fine time stamps at the top
---------------------------

The interpolator runs drive ``gr_cont_top`` with the interpolator selected
and compare every channel word, header and interpolator counter with the
model. The analog half is modelled by ``tb_fine``, and the stamps come from
``dv/model/gr_fine_model.py``, which ``gr_model.py`` uses for every event
whose CONFIG entry sets ``TIME_SRC``. Generate the cases with
``gen_fine_cases.py`` (see `Running the model`_) and run them with
``make test-unit UNIT=cont_top RUNS=fine_random,fine_edge``.

Interpolator model
~~~~~~~~~~~~~~~~~~

``tb_fine`` holds the 64 hit registers and the reference register. A hit
register latches at the rising edge of its ``i_disc`` bit, and the reference
register at each rising bunch edge plus the reference skew. A register
latches the 32 taps of a DLL locked to the core clock, with tap 0 offset by
the DLL skew and the other taps at the offsets of the ``taps`` line (equal
taps without it), and both count pins as they stand at the
edge. It raises its ready line 0.2 to 1.0 ns later, ignores edges while it
is full, during its clear cycle and for 0.3 ns after it, and drops its
ready line within 1.0 ns of the edge that starts the clear cycle. The data
of the register selected in a cycle is unknown from 0.15 ns after the edge
to a random delay of at most 1.8 ns, and then holds the register's latched
values. Every delay is drawn per event with ``$urandom`` inside its limit.
While ``i_fine_lock`` is low the DLL drifts: from eight core cycles after
the fall to the rise, each latch takes the clean pattern of a random phase.

The testbench starts the core clock so that its first rising edge after
the start of bunch 0 comes at the phase the stimulus gives, and checks it.
After ``i_rst_n`` in traffic it waits up to 651 bunches (the period of the
two clocks' phase at 25 ns and 2.604 ns) before it replays the stimulus, so
the replay sees the same phase.

.. list-table:: Pin checks of ``tb_fine``
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - clear follows the select
     - ``o_fine_clear_sel`` differs from the ``o_fine_sel`` of the previous
       cycle, or selects a register above 64
   * - one clear per read
     - a register is cleared again within five cycles (the hold-off), or a
       clear hits a register whose data was not stable at the sampling
       edge, outside the lock-low time and 100 cycles after a relock or a
       reset
   * - read age
     - a register stays latched for more than 512 core cycles while the core
       runs
   * - counts
     - ``o_fine_count_rise`` does not step by one in binary (it may go to 0
       for a reset), or ``o_fine_count_fall`` differs from it after a
       falling edge, except when it clears half a cycle before a reset
   * - known pins
     - the select, clear or count is unknown 64 core cycles after
       ``i_rst_n``

Stimulus lines
~~~~~~~~~~~~~~

The interpolator cases give every offset in whole picoseconds and add the
lines below. A file without a ``clocks`` line keeps a random core phase, and
``tb_fine`` then draws its skews within the specified bounds.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Keyword
     - Fields
     - Meaning
   * - ``clocks``
     - ``%d %d %d %d %d``
     - bunch period, core period, time from the start of bunch 0 to the
       next rising core edge, DLL skew of tap 0 and reference skew, all in
       ps. Bunch 0 only.
   * - ``taps``
     - 32 × ``%d``
     - offset of each DLL tap from its place in ps, tap 0 first and 0,
       each within 81 ps (one unit) and later than the tap before. Bunch 0
       only. The generator draws them once per case from its seed.
   * - ``lock``
     - ``%f %d``
     - offset, level: ``i_fine_lock`` from the offset on
   * - ``refflip``
     - ``%h``
     - taps flipped in the reference latch of this bunch
   * - ``skew``
     - ``%d``
     - reference skew in ps from the edge that starts this bunch
   * - ``disc``, ``tot``
     - a last ``%h`` field
     - taps flipped in the latch of the pulse's leading edge (the first
       pulse of a ``tot`` line)

A flip mask has bit ``j`` set to flip tap ``p + j`` (modulo 32) of the clean
pattern of phase ``p``. The generator draws a bubble next to either
transition or both for six edges in ten, and some reference bubbles:
``p - 1`` and ``p + 2`` move the decoded phase by one unit, ``p - 2``,
``p + 3``, ``p - 17`` and ``p - 14`` leave it. Mask ``60`` gives a pattern
with no valid transition. Because the stimulus carries the bubbles, the
model predicts the decoded phase exactly.

Expected stamps
~~~~~~~~~~~~~~~

For each latch the model builds the taps and counts from the clock phases,
decodes them with the majority filter, chooses and extends the count and
forms ``T = 32 N + p``, exactly as specified. It pairs each reference with
its bunch, gives every hit the bunches of the two-sided guard and writes
the first stamp of each channel and bunch. A channel word of an event in
interpolator mode carries the stamp of its channel in its column's bunch
when the hit bit is set, and 0x800 otherwise. ``no_stamp`` and
``CNT_FINE_NO_STAMP`` follow from the words, the suppressed and truncated
channels included. A read hit counts in ``CNT_FINE_NO_BUNCH`` when no known
bunch next to it takes it within -32 to 339, as for a hit whose own
reference edge was lost.

The receiver compares a stamp within one unit, and 0x800 exactly. Where a
timing that the specification bounds but does not fix decides the outcome,
the model accepts the stamp or 0x800, and nothing else:

* an edge that may arrive before or after the clear of its register, which
  is read within 24 core cycles when at most four other edges come within
  40 cycles before and 16 after it, and otherwise within 480;
* an edge from 480 cycles before the lock falls to eight cycles after the
  fall, or from eight cycles before the lock rises to 80 cycles after it,
  and a hit whose bunches border a reference latched then (an edge in
  between has no stamp);
* an edge from 480 cycles before the STOP on the pins of a core soft reset
  to 104 cycles after the latest end of its handshake, for a column
  converted after the reset only when the edge came after that STOP (an
  earlier one has no stamp), and every hit of an event in the reset's
  window;
* a hit whose bunch may have lost its column message to a bunch soft reset
  (two bunches before the STOP to one after the latest end of the
  handshake).

An edge less than two core periods and 0.5 ns (5.7 ns) after the latch of
its register is certainly ignored, because the clear cycle cannot start
before the ready line has passed the synchronizer, and the earlier stamp
stays.

``fine.txt`` lists each open field as ``time frame word count fields``,
each header 1 whose ``no_stamp`` is open as ``header frame count words``,
and the bounds of the four counters at each read as
``counter start address low high``. The reads in ``reads.txt`` leave those
counter bytes out. The model fails
a case that reads the counters before its last frame is sent, clears them,
or holds two edges of one channel whose latches both depend on timing.

Cases
~~~~~

Every case converts at 8 bits with ``TIME_SRC`` set at the run start,
keeps each channel quiet for 55 bunches after a hit so that its register is
read before the next edge, and spaces its accepts so that the uplink keeps
up. Each one ends by reading the counters,
``CNT_FINE_BAD_TAPS`` to ``CNT_FINE_LOCK_LOSS`` among them.

.. list-table::
   :header-rows: 1
   :widths: 18 52 18 12

   * - Run
     - What it covers
     - Case and plusargs
     - Status
   * - ``fine_random``
     - random hits and accepts at latency 12 with bubbles, two hits and one
       reference with a pattern of no valid transition, an external trigger
       (hit channels with no edge) and the reference skew changing sign
     - ``fine_random``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_edge``
     - 160 hits within one core period of a bunch edge on either side,
       accepted with window 1, under a reference skew of about 1.7 ns and
       then its opposite, so stamps fall before their reference and past
       the next one
     - ``fine_edge``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_burst``
     - eight bursts of an edge on every channel within the guard of one
       reference edge (128 writes each), split between two columns
     - ``fine_burst``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_contention``
     - four rounds of seven single-column events converted back to back
       (short ramp counts, latency 50), each followed by a burst on every
       channel inside the guard while the uplink reads frames from the
       shared derandomizer port; edge to write at most 260 and read age at
       most 199 core cycles (``make fine-bounds``)
     - ``fine_contention``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_clear_edge``
     - a burst on every channel, then a second edge on each channel two to
       nine bunches later, around its register's clear, eight times
     - ``fine_clear_edge``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_full_reg``
     - a second pulse 1 ns after the first falls, while the register holds
       the first edge, on 1 to 3 channels in 40 events
     - ``fine_full_reg``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_lock``
     - the lock low for 300 bunches and for 20 bunches in traffic
     - ``fine_lock``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_time_src``
     - ``TIME_SRC`` written 0, 1, 0 and 1, each taken at a RESYNC with
       accepts just before it
     - ``fine_time_src``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_latency1``
     - latency 1, ramp reset 2 and settle 1, a calibration pulse on every
       channel (or on 60, between two single-hit columns) with charges of 2
       to 7 codes, every 360 bunches
     - ``fine_latency1``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_sreset_bunch``, ``fine_sreset_core``
     - each soft reset alone in traffic at latency 40, with an accept and
       hits in the first bunch after the handshake and ``FINE_CTRL`` written
       and read as soon as the bus is free; for the bunch, two pulses a
       bunch through the handshake; for the core, a column pending across
       the reset and a pulse every 4 ns from 9 to 17 bunches after the STOP,
       so that an edge meets the first core cycle out of reset
     - ``fine_sreset_bunch``, ``fine_sreset_core``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_reset``
     - ``i_rst_n`` in the random traffic, then the whole case again
     - ``fine_random``, ``+reset_at``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_random_state``
     - the random traffic from a random register state
     - ``fine_random``, ``+random_state``
     - passes, ``make test-unit UNIT=cont_top``
   * - ``fine_tp``
     - pulses of exact TOT with the trigger-primitive link enabled, every
       link word and stamp checked
     - ``fine_tp``
     - passes, ``make test-unit UNIT=cont_top``

Cover points
~~~~~~~~~~~~

``tb_fine`` prints these at the end of every run, the points from
``fine_hit_before_bunch_edge`` on only once they are reached, and
``tb_cont_top`` prints ``fine_with_tp_link``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Counted when
     - Reached by
   * - ``fine_full_reg``
     - a hit edge arrives while its register is full
     - ``fine_full_reg``, ``fine_clear_edge``
   * - ``fine_edge_in_clear``
     - a hit edge arrives during its register's clear cycle or within
       0.3 ns after it
     - ``fine_clear_edge``
   * - ``fine_clear_edge``
     - a hit register latches within one core period of the earliest time
       after its clear
     - ``fine_clear_edge``
   * - ``fine_burst_guard``
     - every hit register latches within one core period of one reference
       edge
     - ``fine_burst``
   * - ``fine_lock_loss``
     - the lock falls after ``i_rst_n``
     - ``fine_lock``
   * - ``fine_ready_at_reset_exit``
     - a register holds an edge when the count starts again after a soft
       reset of the core
     - ``fine_sreset_core``
   * - ``fine_edge_at_reset_exit``
     - a hit edge comes within one core period of that restart
     - ``fine_sreset_core``
   * - ``fine_latency1_drain_wait``
     - a charge run ends while a register of its column's bunch is full or
       before the reference of two bunches later is due
     - ``fine_latency1``
   * - ``fine_hit_without_column``
     - a hit edge comes in a bunch with no column open while running
     - ``fine_sreset_bunch``
   * - ``fine_stamp_before_reference``
     - a stamp below 0 is received and matches
     - ``fine_edge``
   * - ``fine_stamp_after_next_reference``
     - a stamp of 308 or more is received and matches
     - ``fine_edge``, ``fine_burst``
   * - ``fine_time_src_both_ways``
     - the time source of a frame differs from the one before, counted as
       the lesser of the two directions
     - ``fine_time_src``
   * - ``fine_hit_before_bunch_edge``, ``fine_hit_after_bunch_edge``
     - a hit edge comes within one core period before or after a rising
       bunch edge
     - ``fine_edge``, ``fine_burst``
   * - ``fine_relock``
     - the lock rises again after a loss, after ``i_rst_n``
     - ``fine_lock``
   * - ``fine_bunch_sreset_first_hit``
     - a hit edge comes in the first bunch that selects a column after a
       bunch soft reset has stopped the selects
     - ``fine_sreset_bunch``
   * - ``fine_rst_n_in_traffic``
     - ``i_rst_n`` falls after hit edges have come since the last reset
     - ``fine_reset``
   * - ``fine_stamp_checked``
     - a received stamp matches, counted for random traffic with accepts
       and every other run
     - every ``fine_*`` run
   * - ``fine_counters_read``
     - a read of the fine counters is checked against the model's bounds
     - every ``fine_*`` run
   * - ``fine_stamp_after_random_start``
     - a received stamp matches in a run that starts from a random register
       state, seen at ``o_fine_count_rise`` before the first release of
       ``i_rst_n``
     - ``fine_random_state``
   * - ``fine_with_tp_link``
     - a received stamp matches in a run whose trigger-primitive link sends
       data words
     - ``fine_tp``

Both simulators start ``fine_random_state`` from a random state. The
Verilator build draws every register and memory from the run's seed.

Model self-tests
~~~~~~~~~~~~~~~~

``test_fine_model.py`` checks the clean patterns of the specification,
every bubble next to each transition, patterns with no valid transition,
the Gray codes, the count choice, exact times for DLL skews up to 7.9
units, the count extension up to an age of 480 and its alias at 512, the
guard and range over a whole bunch, a full register, an edge near a clear,
a lost reference edge, unequal taps within their limit, a guard stamp
decoded past 339 through the tap spread (not written, by the candidate
rule), and header 0 bit 27, ``no_stamp`` and the counters of a short case.


Loss target and conversion time
-------------------------------

``make loss`` runs the loss target of the continuous build four times: with
the Wilkinson time, with the interpolator selected (``FINE_CTRL.TIME_SRC``
written before the run starts), in AUTO with the Wilkinson time
(``GAIN_CTRL`` written before the run starts), and with the Wilkinson time
and both signature compares enabled. Each run generates its own
stimulus and model outputs with ``gen_loss.py`` into ``build/loss/<run>/``
and writes its log there as ``loss.log``. The target fails if any run
misses. To run one of them, give ``LOSS_RUNS=wilkinson``, ``LOSS_RUNS=interp``,
``LOSS_RUNS=auto`` or ``LOSS_RUNS=checks``, and to shake out a change on a shorter run, give
``LOSS_BUNCHES`` as well.

Both runs convert at 10 bits with latency 128 and put a hit on one or two
channels in one bunch of ten. Accepts come as a 100 kHz Poisson process, each
moved to the accept time of the next hit bunch, over 2 million bunches.
Every hit is a pulse of random TOT, and the trigger-primitive link runs at
latency 40. The interpolator run differs in these points:

* The stimulus fixes the clock phases with a ``clocks`` line, so ``tb_fine``
  latches each leading edge at its exact time and the model computes every
  stamp from the same edge times.
* A channel stays quiet for 55 bunches after a hit, so its register is read
  before its next edge. The hits therefore differ from those of the
  Wilkinson run.
* Six leading edges in ten carry a bubble next to a transition of the tap
  pattern.
* The interpolator counters are read after the last frame.
* The generator fails unless the model gives every hit channel word of
  every event one stamp that no timing freedom leaves open.

The AUTO run differs from the Wilkinson run in these points:

* Every cell holds a high-gain and a low-gain sample, drawn as in the
  ``gain_*`` cases from a pedestal of each channel and gain and a gain ratio
  of 6 to 12 per channel. A quarter of the hits lie past the high gain's full
  scale, and the rest span the high gain's range, so AUTO picks the low gain
  for some of them through the timeout and for others through ``SWITCH``
  (0xB40).
* The channels without a hit keep samples of no charge and pick the high
  gain.
* ``CNT_GAIN_LOW`` is read after the last frame. The testbench checks it
  against the model's count less every channel of the columns that the
  allowed losses can take, up to the model's count.
* The generator fails unless every column is converted in AUTO and both
  gains are picked.

The run with both compares has the traffic of the Wilkinson run. After the
settings it waits two passes, reads ``REG_CRC``, both pass counts and
``TAB_CRC``, and writes ``REG_CRC_REF``, ``TAB_CRC_REF`` and ``CRC_CTRL``
(both enable bits) in three transactions, the references computed by the
model. During the traffic it reads both pass counts twice, 6,000 bunches
apart, at 20, 40, 60 and 80 % of the run, and after the last frame every
register of the feature. The model gives the range of each pass count's
advance between two reads, modulo 256, and the testbench fails when a read
falls outside it or a second read never comes.

``tb_cont_top`` splits ``o_up_data`` into frames a second time in the loss
runs and counts every channel word of every frame with ``TIME_SRC`` set
against the model's word and the fields that ``fine.txt`` accepts. It goes
on past the first difference in a frame, so the count of differing words is
exact. A frame with ``data_lost`` or an overflow record counts as lost and
is not compared. In the AUTO run the frame checker compares every frame
that is not lost with the model, as in every lossy case, and
``scripts/loss_figures.py`` counts the frames it reports. A frame is reported
at its first differing word, so a count of 0 frames means that no word
differs. ``scripts/loss_figures.py`` reads the figures from the log and fails
the run when a line is missing.

.. list-table:: Pass criteria of ``make loss``
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Passes at
     - Runs
   * - accepts whose event loses data
     - below 0.1 %
     - all
   * - closures lost (``CNT_TP_LOST``) and link words differing from the
       model
     - 0 and 0
     - all
   * - frames sent with the interpolator and compared
     - every frame not lost
     - interpolator
   * - hit channel words with a stamp
     - all
     - interpolator
   * - hit channel words at 0x800
     - 0
     - interpolator
   * - channel words differing from the model (a stamp by more than one
       unit, or any other bit)
     - 0
     - interpolator
   * - channel words without a hit at 0x800
     - all
     - interpolator
   * - ``CNT_FINE_BAD_TAPS``, ``CNT_FINE_NO_STAMP``, ``CNT_FINE_NO_BUNCH``,
       ``CNT_FINE_LOCK_LOSS`` after the last frame
     - within the model's bounds (0 to 0)
     - interpolator
   * - frames not lost that differ from the model (a gain bit, a code by
       more than one LSB, or any other bit)
     - 0
     - AUTO
   * - ``CNT_GAIN_LOW`` after the last frame
     - within the model's bounds, and not 0
     - AUTO
   * - ``CRC_STATUS``, ``CNT_SEU_REG``, ``CNT_SEU_SHADOW``,
       ``CNT_SHADOW_ERR``, ``CNT_REG_CRC_ERR`` and ``CNT_TAB_CRC_ERR`` after
       the last frame
     - 0
     - both compares
   * - ``REG_CRC`` and ``TAB_CRC`` after the last frame
     - equal to their references
     - both compares
   * - advance of each pass count between two reads
     - within the model's range
     - both compares

Conversion time
~~~~~~~~~~~~~~~

``make conv-time`` measures the conversion time of a column at the top. The
conversion time is the number of core cycles between the rising edges of
``o_rd_col_en`` of two columns converted back to back, with 64 channels,
the default ramp counts (40 and 40) and no comparator firing in either run,
so every run lasts the whole ramp and every channel times out. This is the
period that the ``measure_cont`` and ``interp_measure`` runs of ``make
test-unit UNIT=wilk`` take between the column accepts of ``gr_wilk``, and
their condition "every comparator at full scale" is the same one.

The stimulus (``gen_conv_time.py``) holds one block for each resolution
from 8 to 12 bits and each time source, the Wilkinson block first, and
after them one block in AUTO for each resolution, with the Wilkinson time.
In the AUTO blocks both charge samples and the time of every channel lie
above full scale, so neither gain's comparator fires and the dual charge run
lasts the whole ramp. ``RESOLUTION``, ``FINE_CTRL`` and, in the AUTO blocks,
``GAIN_CTRL`` are written and taken at a RESYNC, then
five bunches in a row each get one hit and are accepted at latency 20, so
the five columns queue behind the first. With ``+conv_time`` the testbench
prints the core cycle of every rise of ``o_rd_col_en``, and
``scripts/conv_time.py`` takes the period between the third and fourth
columns of each block. That period must equal the one before it, and it
must not exceed the specification's period at the top, which is the bound at
``gr_wilk`` plus one cycle for the EVENT entry of each single-column event:
``2 (40 + 40 + 2^R + 2) + 64 + 4`` with the Wilkinson time, in EXTERNAL
and in AUTO alike, and ``40 + 40 + 2^R + 2 + 2 × 64 + 4`` with the
interpolator. The script prints
the bound at ``gr_wilk`` beside it. The frames are compared with the model as
in any other run.

The two measurements differ in the stamp port. In ``interp_measure`` the
drain loses every second turn of the port to stamp writes, while in this
stimulus the stamps of a block are written before its first accept, so no
write competes with a drain. The top's interpolator figures are therefore the
conversion time without contention, and the unit's are the time under the
heaviest contention.

.. list-table:: Core cycles per column at the top, ``make conv-time``
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10 10

   * - R
     - Wilkinson
     - Top bound
     - ``gr_wilk`` bound
     - Interpolator
     - Top bound
     - ``gr_wilk`` bound
     - AUTO
     - Top bound
     - ``gr_wilk`` bound
   * - 8
     - 744
     - 744
     - 743
     - 412
     - 470
     - 469
     - 744
     - 744
     - 743
   * - 9
     - 1,256
     - 1,256
     - 1,255
     - 662
     - 726
     - 725
     - 1,256
     - 1,256
     - 1,255
   * - 10
     - 2,280
     - 2,280
     - 2,279
     - 1,174
     - 1,238
     - 1,237
     - 2,280
     - 2,280
     - 2,279
   * - 11
     - 4,328
     - 4,328
     - 4,327
     - 2,198
     - 2,262
     - 2,261
     - 4,328
     - 4,328
     - 4,327
   * - 12
     - 8,424
     - 8,424
     - 8,423
     - 4,246
     - 4,310
     - 4,309
     - 8,424
     - 8,424
     - 8,423

With the Wilkinson time, in EXTERNAL and in AUTO alike, every column at the
top takes its top bound, and
``measure_cont`` takes the bound at ``gr_wilk``. The four periods
of each block are equal, except the first one at 8 bits in interpolator mode
(406 cycles). From the second column on, the drain at 8 bits overlaps the
uplink sending the previous frame, and the reader's turns on the
derandomizer port stall it for six cycles, so the later periods take 412.


Formal proofs
-------------

The proofs in ``dv/formal`` run with SymbiYosys. Run them all with:

.. code-block:: sh

   make formal

Each job gets at most ``FORMAL_LIMIT`` seconds (1,800 by default) and counts
as proved only when SymbiYosys ends with PASS. A job in prove mode is
unbounded. A job in bmc mode checks every trace from reset up to its depth in
clock cycles, and ``make formal`` prints that depth with the result.

Each harness (``dv/formal/formal_*.sv``) holds the units under proof, drives
their inputs within the assumptions listed below and states each property
twice. Yosys reads an immediate assertion, which is all that ``read_slang``
passes to the proof. The simulator runs the same property as a concurrent
assertion in ``dv/units/formal_harness`` under random stimulus, and
``make formal-faults`` (see `Planted faults`_) shows that each of these
assertions fails on a deliberate bug.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 18 22 36 12 12

   * - Job
     - Units and size
     - Properties
     - Result
     - Run time
   * - ``formal_afifo_b2c``, ``formal_afifo_c2b``
     - ``gr_afifo``, 4 entries of 3 bits, each direction
     - entries read in write order, none lost or duplicated, no read of an
       empty and no write of a full FIFO, pointers move forward, through the
       soft-reset clear
     - unbounded
     - 35 s and 38 s
   * - ``formal_colmgr``
     - ``gr_colmgr``, 4 columns, ``gr_l1m`` left out
     - every column in exactly one state, freed once and from one source,
       at most one open and one waiting column, a free column is selected
     - unbounded
     - 3 s
   * - ``formal_sreset_hs``
     - ``gr_sreset_hs``
     - the handshake ends within 12 bunch clocks plus the drain, and the
       clears rise and fall in the order of ``doc/crossings.rst``
     - unbounded
     - 2 s
   * - ``formal_l1m_order``
     - ``gr_l1m`` with its queue and stream writer, 16-entry accept queue,
       8-entry overflow FIFO, 4 columns
     - ``p_event_accepted``, ``p_order``, ``p_follow``,
       ``p_reset_flagged``
     - bounded, depth 10
     - 38 s
   * - ``formal_l1m_order_full``
     - as ``formal_l1m_order``, after 24 accepts against a stalled stream
       and 21 bunches of draining
     - as ``formal_l1m_order``
     - bounded, depth 54
     - 45 s
   * - ``formal_l1m_order_small``
     - as ``formal_l1m_order``, 4-slot accept queue, 2-entry overflow FIFO,
       latency up to 3, window up to 1
     - as ``formal_l1m_order``, with ``q_queue``, ``q_records``,
       ``q_stream``, ``q_pending``, ``q_watch`` and ``q_held``
     - unbounded (k-induction, length 1)
     - 683 to 1,456 s
   * - ``formal_l1m_colmgr``
     - ``gr_colmgr`` and ``gr_l1m``, 4 columns, 16-entry accept queue
     - ``p_release_held``, ``p_sent_held``
     - unbounded (k-induction, length 1)
     - 129 s
   * - ``formal_dchain``
     - three ``gr_dchain`` chained as on the board, hold limit 0 to 96
     - ``p_one_driver``, ``p_token_bound``, ``p_end_after_token``,
       ``p_map_header``
     - unbounded (k-induction, length 4)
     - 3 s
   * - ``formal_tplink``
     - ``gr_tplink`` at the size of the design, latency 38 to 63
     - ``p_idle``, ``p_reset_idle``, ``p_tagged``, ``p_bcid``, ``p_once``,
       ``p_steady``
     - unbounded (k-induction, length 1)
     - 10 s
   * - ``formal_fine``
     - ``gr_fine_store``, ``gr_fine_place`` and ``gr_fine_done``, 2 columns,
       2 hit registers, a 4-entry write queue, a read stream of 1
     - ``p_owned``, ``p_cleared``, ``p_drain_complete``, with 14 invariants
     - unbounded (k-induction, length 1)
     - 396 s
   * - ``formal_wilk_drain``
     - ``gr_wilk_drain``, 2 channels
     - ``p_tag``, ``p_gain``, ``p_code``, ``p_other``, ``p_flags``,
       ``p_count``, with ``q_follow`` and ``q_hold``
     - unbounded (k-induction, length 1)
     - 3 s
   * - ``formal_cfg_tmr``
     - two ``gr_cfg_tmr`` of 3 bits with a model of the copy flop and of
       the counting chain
     - voted value, write of all copies, disagreement, count step
     - unbounded (k-induction, depth 6)
     - 1 s
   * - ``formal_cfg_sig``
     - ``gr_cfg_sig_compare``, 32 bits
     - no fault from one wrong pass, a fault from two equal wrong passes,
       a lasting fault counted once, a resume forgets the previous pass
     - unbounded (k-induction, depth 6)
     - 1 s
   * - ``formal_map_reader``
     - ``gr_evb_map_reader`` with its output buffer, 2 channels, 2 columns,
       a model of the map RAM
     - ``p_busy``, ``p_quiet``, ``p_word``, ``p_no_read``,
       ``p_drop_bound``, ``p_progress``, with 11 invariants
     - unbounded (k-induction, length 1)
     - 7 s

The run times are from three runs of ``make formal`` with ``FORMAL_JOBS``
set to three jobs each, on the eight-core machine while other jobs were
running. ``formal_tplink`` was timed alone the same way
(``FORMAL_JOBS=dv/formal/formal_tplink.sby``), and so was ``formal_fine``,
which took 288 s of processor time. ``formal_fine`` is
the longest job. ``formal_wilk_drain`` was timed alone, at 3 s and 2.6 s of
processor time, and ``formal_cfg_tmr`` and ``formal_cfg_sig`` alone at about
1.2 s of processor time each, and ``formal_map_reader`` alone at 7 s
and 6.7 s of processor time. The target was not timed with all fifteen jobs
at once.

Accept order
~~~~~~~~~~~~

``formal_l1m_order`` takes ``gr_l1m`` of the continuous build with 2
channels and 4 columns. The accept queue (16 entries) and the overflow FIFO
(8 entries) are sized by package constants, so the proof runs at the size of
the design. The harness numbers the accepts as ``gr_fcmd`` does. Its counter
holds the number of the next accept, steps on every accept while running,
returns to 0 at ECR and is kept through a soft reset. These inputs are free in
every cycle:

* accept, ECR (never in the bunch of an accept), running, boundary and load;
* latency and window, which change only at a load, so CONFIG entries and
  ``config_change`` records both occur;
* commits of columns that ``gr_l1m`` does not hold;
* the quiesce of a soft-reset handshake, a bunch soft reset (the unit's
  reset) in any cycle inside the quiesce, and a second ``sreset_done`` pulse.
  The first pulse comes in the bunch after the quiesce ends, as in
  ``gr_sreset_hs``;
* the stream FIFO's ready.

The harness picks any one accept that ``gr_l1m`` takes and counts the events
ahead of it in the stream. Counting rather than comparing numbers keeps the
check exact across ECR, when numbers repeat.

.. list-table:: Accept order properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_event_accepted``
     - An EVENT entry is written only while an accept is in flight, so no
       event is invented or sent twice.
   * - ``p_order``
     - The EVENT entry in the place of the picked accept carries its number.
       A record beyond the overflow FIFO carries the number after the
       previous EVENT entry instead, as specified.
   * - ``p_follow``
     - The next EVENT entry carries the number of the next accept taken, or
       the number after the picked one for a record beyond the overflow
       FIFO. Accepts lost in a handshake leave the gap that the counter left.
   * - ``p_reset_flagged``
     - After a handshake exactly one EVENT entry carries ``soft_reset``: the
       first one written that was accepted after every accept lost in a
       handshake, unless it is a record beyond the overflow FIFO, which passes
       the flag on. At each lost accept the harness notes how many events
       are still owed, all of them accepted earlier, and counts them down as
       they are written. A count rather than a mark on a running total keeps
       the check right when the totals wrap.

At the size of the design the proof is bounded at 10 cycles from reset,
which holds at most eight accepts, so it never fills the queue. Each further
free cycle makes the check about five times slower, because the solver has
to count accepts against entries. PDR did not finish in 15 minutes at this
size, nor did k-induction with the layout of the queue and of the overflow
records written as an invariant.

``formal_l1m_order_full`` reaches the full queue with the same harness
(``FILL`` and ``DRAIN``). It starts with 24 accepts in 24 bunches while the
stream is stalled, which fill the queue with a CONFIG entry and 14 events and
leave 8 records in the overflow FIFO and 2 beyond it. The stream then drains
for 21 bunches, and the last 7 bunches up to depth 54 are free. No load,
handshake, ECR or commit falls in the first 45 bunches, which are fixed
except for the accept that the harness picks. The free bunches meet the last
stored records, the records beyond the overflow FIFO, new events behind them,
and handshakes, bunch soft resets and ECR among them.

``formal_l1m_order_small`` proves the same four properties unbounded at a
small size. ``gr_l1m`` takes the depths of its accept queue and overflow FIFO
as parameters (``AQ_SLOTS`` and ``OVF_SLOTS``, which default to the
package's ``AQ_DEPTH`` and ``OVF_DEPTH``). The job sets 4 slots and 2
entries, so three queued events fill the queue and a few accepts against a
stalled stream reach the stored records and the records beyond the FIFO.
Latency is at most 3 and window at most 1. The other inputs are as free as
in the bounded jobs, with one more assumption: no accept is taken while
65,535 events are owed, because the harness counts them in 16 bits. The
proof therefore says nothing about a longer backlog.

The induction holds because the harness, built with ``INDUCTION`` set, also
asserts the invariants below. They lay out the events that the unit owes in
stream order. Each queue entry gives its EVENT entry, unless the stream
writer has already sent it, and then its overflow records. Of all the
records counted on the entries, each stored record follows the records
beyond the FIFO that it counts, in the order of the overflow FIFO, and the
records beyond the FIFO behind the last stored one come last.

.. list-table:: Accept order invariants
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Check
   * - ``q_queue``
     - The count of the accept queue is at most its size, its tail is its
       head plus its count, a full queue ends with a CONFIG entry, and no
       queued event carries ``bcid_unknown``.
   * - ``q_records``
     - The count of the overflow FIFO is at most its size, its tail is its
       head plus its count, no stored record carries ``bcid_unknown``, and
       the records counted on the queue entries are the stored records, the
       records beyond the FIFO that each of them counts, and those behind
       the last one. Each of these counts fits the 16-bit count of events
       owed.
   * - ``q_stream``
     - The stream writer is in a column phase only on an event with a column
       left, and in an overflow phase only with 1 to the entry's count of
       records left. Its last event number equals the one that the harness
       follows, and it holds the ``soft_reset`` flag (for the next event
       written, owed to the next accept, or stored with a queued event or
       record) exactly while the harness has a soft reset pending.
   * - ``q_pending``
     - The events owed equal the accepts taken less the EVENT entries
       written.
   * - ``q_watch``
     - The event at the place of the picked accept carries its number, and
       the event behind it the number of the next accept taken, unless it is
       a record beyond the FIFO.
   * - ``q_held``
     - The flag is held in at most one of its three places, and the queue
       and the overflow FIFO store it exactly when the stream writer counts
       it as stored. While a handshake that lost an accept goes on, every
       event owed is older than that accept. Otherwise a flag owed to the
       next accept has only records beyond the FIFO behind the older events,
       a stored flag is on the first stored event behind them, and with the
       flag in neither place no older event is left.

The bounded jobs leave these assertions out, because they make the bounded
search several times slower. The proof runs on Bitwuzla, because Yices gave
no answer within 8 minutes.

The simulator twin runs the harness at both sizes, the small one
(``u_l1m_order_small``) with latency clipped to 3 and window to 1, and
without the fixed start of ``formal_l1m_order_full``. Its runs stall the
stream for up to 120 bunches and report the overflow records and the records
beyond the overflow FIFO that they checked. The twin checks the six
invariants at both sizes as well, and each of them has a planted fault. Its
runs rarely lose an accept in a handshake while a flagged event is still
queued, so they do not reach the clear of a stored flag. A fault that skips
that clear passed ``harness_1`` and ``harness_4``, so it is not a row of the
table below. The small proof fails on it (``q_held``).

In a core soft reset the events queued in ``gr_l1m`` survive. They are older
than the accepts lost during the handshake, so the flag passes them and goes
to the first accept taken after it. A flag already stored with a queued
event is then cleared.

Column release and streaming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal_colmgr`` leaves ``gr_l1m`` out and assumes that it releases only held
columns and streams only a held column that it does not release in the same
bunch. ``formal_l1m_colmgr`` connects ``gr_l1m`` to ``gr_colmgr`` at 4
columns, as in ``gr_core``, and checks these two assumptions:

.. list-table:: Column release properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_release_held``
     - Every column that ``gr_l1m`` releases is held, pending or queued.
   * - ``p_sent_held``
     - A column streamed is held and not released in the same bunch. A
       column already streamed is in the core, so none is streamed twice.

Hits, vetoes, running, the active depth, accepts, loads, backpressure, the
quiesce, the bunch soft reset of both units together and the freeing of core
columns during the quiesce are free. The core returns only columns it holds.
The harness reads the falling-edge veto cell as a rising-edge flop
(``dv/formal/formal_cell_sync.sv``), so one proof step is one bunch clock.
The veto input is free, so this drops no sequence of the cell's output.

The proof is unbounded. The induction holds because the harness also
asserts the ownership that the Murphi model checks (``doc/column_protocol.rst``)
in the terms of the RTL. Every column is in exactly one state of
``gr_colmgr`` and at most one column is open and one waiting. The held
columns are exactly those in the pending list and those that the queued
events have not yet streamed, each once. The pointers of the pending list,
the queue and the stream writer are consistent. So every release path is
covered at any queue level: expiry, a latency or window change, an overflow
record and a cut by a handshake.

Chain readout
~~~~~~~~~~~~~

``formal_dchain`` chains three ``gr_dchain`` units as on the board, each
``o_end_readout`` driving the next ``i_start_readout``. The FIFO data, map
valid and map lost, hold, cut and ``sreset_done`` of each chip are free in
every cycle. A chip's unit reset may come in any cycle once its hold has
found it idle, as the drain of a bunch soft reset ensures. A chip's map is
offered only while its ``o_dropping`` is low, as ``gr_fcmd`` ensures by
ending CONVERSION only after a drop. The DAQ raises
``i_start_readout`` of the first chip only when no chip holds or waits for the
token, or while the first chip sends, to test a second rise. The hold limit
is free and constant from 0 to 96.

.. list-table:: Chain properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_one_driver``
     - At most one ``o_dout_oe`` is high in every cycle.
   * - ``p_token_bound``
     - A chip that took the token pulses ``o_end_readout`` within
       ``max(HOLD_LIMIT, 50)`` edges. 50 edges are the no-map record (48
       bits), the released cycle and the pulse.
   * - ``p_end_after_token``
     - Every ``o_end_readout`` follows a token taken, within that bound.
   * - ``p_map_header``
     - A map token with a header word at the FIFO read side takes that
       header at the token, and the record carries its column count.

Only ``i_rst_n`` clears the count of a token taken, so a soft reset that
ended a record without its pulse would fail the proof. The induction holds
because the harness also asserts that the token is in exactly one place,
that ``o_dout_oe`` and ``o_end_readout`` follow the state of the record, and
that the edges still to come in the record never pass the limit. The proof
leaves out the contents of the record, which ``dv/units/dchain`` checks bit
by bit, and hold limits above 96.

Trigger-primitive link
~~~~~~~~~~~~~~~~~~~~~~

``formal_tplink`` takes ``gr_tplink`` alone. The entry read from the result
array, the BCID, ``TP_CTRL`` and a bunch soft reset are free in every bunch
clock. Latency is held within its clamped range of 38 to 63 bunches, and no
entry holds four codes of ``7F``, which no sum compresses to. The harness
counts the bunches from the hard reset as the link does, so bunch ``t`` is the
count when the word is on ``o_tp_data`` and the word describes bunch
``t - L``. It watches one bunch, chosen freely and held constant, and the
slot of the BCID history that bunch maps to.

.. list-table:: Link properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_idle``, ``p_reset_idle``
     - The link sends the idle word after an edge with ``ENABLE`` clear or
       with the bunch domain in reset.
   * - ``p_tagged``
     - A data word (any word other than the idle word and an error word)
       carries the error bit and the four codes of the entry read for it,
       and that entry's tag is ``t - L``.
   * - ``p_bcid``
     - Every word whose bunch maps to the watched slot carries the BCID last
       stored there, which is given one bunch after the bunch it belongs to
       and cleared to 0 by a bunch soft reset.
   * - ``p_once``
     - The watched bunch goes out in at most one data word until it falls
       64 bunches behind the count.
   * - ``p_steady``
     - Once ``ENABLE`` and ``L`` have been in force and the bunch domain out
       of reset for ``L + 3`` edges, every word describes ``t - L``. It is
       the entry when its tag is ``t - L``, and otherwise the error word
       with a pulse on ``o_cnt_missing``.

The bound of ``p_steady`` is tight after a start at constant latency, when
the first word that describes a bunch follows ``L + 2`` idle words. After a
latency change the repeated bunches end within it, because ``L`` grows by at
most 25.

The induction holds because the harness also asserts that its count, the
watched BCID slot and the run flag equal those of the link, that the last
bunch described lies no further behind the count than the fill and than
``L + 1`` bunches, that a data word leaves its bunch as the last one
described, that the fill and the last bunch described agree with the steady
count, and that a watched bunch already sent lies 39 to 64 bunches behind the
count and no later than the last bunch described. The proof leaves out the
result array and the core, whose entries are free. The ``tplink`` unit runs
check the words with the array and a core-side writer.

The simulator twin (``tb_formal_tplink``) drives eight harnesses with the
same stimulus and watched bunches spread over the count and the BCID
history. Three entries in four carry the tag of the bunch described, and the
others a tag 64 bunches early or late or a random one. Latency changes about
once in 100 bunches (``tplink_1``) or 33 bunches (``tplink_2``), and soft
resets and short disabled spells come at random. Each run reports what it
checked and fails when fewer than a quarter of its words are data words, or
when it saw no entry of another tag, no bunch described again after a
latency increase, no word at a steady setting, no data word of a watched
bunch or no soft reset.

Fine stamp store
~~~~~~~~~~~~~~~~

``formal_fine`` takes the three units of ``gr_fine`` that hold a column's
stamps from its message to its drain: the store with the owner and valid
bits of each column, the placement with its write queue, and the
completion. ``gr_fine_read`` and ``gr_fine_hist`` are left out. The harness
stands in for them with a model of the hit registers and of the read stream
between the selects and the head of the hit queue, and the drain is free.
The store, the placement and the completion take their sizes as parameters
(``COLUMNS``, ``CHANNELS`` and ``WQ_DEPTH``, which default to
``CONT_COLUMNS``, ``CONT_CHANNELS`` and ``FINE_WQ_DEPTH``), and the RAM is
the behavioural model of ``gr_ram_sp`` at the small size.

The harness labels every edge with the earliest bunch it can be written for,
so a hit labelled ``e`` may take stamps for ``e`` and ``e + 1``. These
inputs are free in every cycle, within the rules of the interface
specification:

* the copy of the bunch count, which steps by one at most once in 8 core
  cycles (384 MHz against 40 MHz, less the synchronizer's jitter);
* one column message per bunch, for the bunch the copy shows, with any
  column or none;
* one reference pairing per bunch at most, for the bunch the copy shows or
  the one before, each later than the last;
* an edge into an empty register, labelled with a bunch that the completion
  cannot have reached yet: the copy is at most three bunches on and no
  reference of the bunch two later has been paired in the last 8 bunches.
  A register with an edge is pending from the next cycle until it is read;
* the pending bits of the other registers (hold-off), selects of pending
  registers, each read kept or discarded, and the acknowledge of a marker
  request in a slot that selects no register;
* the hit queue's head, presented or not. A hit's candidates are free, but
  a candidate that can take a stamp is the hit's bunch or the next one,
  inside the 32 bunches of the history, and names the watched column only
  for a bunch whose message named it;
* drain reads of columns whose done bit is set, never of the column named
  by a message in the same cycle;
* core soft resets, which empty the read stream and drop the edges held.

Every edge is read, every stream item placed and every marker request
acknowledged within 63 bunches, which the read-age bound of the
specification covers. The harness watches one column and one channel,
chosen freely and held constant.

.. list-table:: Fine stamp store properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_owned``
     - A stamp written into the watched column belongs to the bunch that
       owns the column once the message of the same cycle, if any, has been
       applied.
   * - ``p_cleared``
     - An entry of the watched column is valid only if a stamp was written
       into it after the column's last message, so the message clears the
       valid bits before any stamp of its bunch is written.
   * - ``p_drain_complete``
     - Once a drain has read the watched column, no stamp is written into it
       until its next message. A stamp after the first read would mean that
       the drain started before the bunch was complete.

The proof runs at 2 columns, 2 hit registers, a write queue of 4 entries
and a read stream of 1 entry. At this size a column can be reopened while
late stamps of its previous bunch wait, and a drain can follow the
completion of its bunch within a few cycles. The bunch count, the history
length and the completion limits (``FINE_DONE_AGE`` and ``FINE_DONE_LAG``)
are those of the design.
The induction holds because the harness, built with ``INDUCTION`` set, also
asserts the invariants below. They state that every stamp in flight is for
a bunch that is not yet complete, is too old to be looked up, or does not
own the watched column, and that the reads behind a marker are for later
bunches.

.. list-table:: Fine stamp store invariants
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Check
   * - ``q_count``, ``q_fresh``
     - The counters and pointers of the queue and the stream lie in their
       ranges, the queue leaves room for the writes of a hit taken, and in
       the first cycle out of reset every unit is empty.
   * - ``q_done``
     - The next bunch to complete and the tracked bunch lie 1 to 48 bunches
       behind the count, and no edge of the tracked bunch can still latch.
   * - ``q_ref``, ``q_requested``, ``q_closed``
     - The harness follows the last pairing as the completion does, no edge
       can latch for the last bunch whose marker was requested, nor for the
       bunch completed last.
   * - ``q_watch``
     - The harness follows the owner of the watched column, a drained column
       is done, and the owner of a column that is not done has not been
       completed yet.
   * - ``q_queue``, ``q_order``, ``q_time``, ``q_access``
     - Every write in the push stage, the queue and the store's access
       register is at most 33 bunches old plus the steps it waited, and is
       not for the completed owner of the watched column. The markers are in
       bunch order and every write behind a marker is for a later bunch. An
       entry that waited ``c`` cycles at place ``p`` of the queue has
       ``c + 2p`` below 2 ``WQ_DEPTH``, because the store gives the queue
       every second contested cycle.
   * - ``q_stream``, ``q_held``
     - No hit in the stream or in a register can give a stamp to the
       completed owner of the watched column, every hit and register behind
       a marker is for a later bunch, and a register of the tracked bunch is
       in the completion's snapshot.

PDR gave no answer in 15 minutes at 4 columns, 4 registers, a stream of 2
and the write queue of the design, nor in 24 minutes at 2 columns, 2
registers and a stream of 1. With the invariants, Yices gave no answer in
15 minutes at the larger size, nor Bitwuzla in 10 minutes with a write
queue of 4. At the small size Yices and Boolector gave no answer within 8
minutes, so the job runs on Bitwuzla.

The proof leaves out the tap decode, the bunch pairing and the candidate
lookup, whose results are free within the rules above, and the values of
the stamps. The ready synchronizers are not modelled. A register is
pending from the cycle after its edge, so the proof counts on the margin of
the completion rule to cover their delay. The ``fine`` unit runs check
these parts against the model of the interpolator.

The simulator twin (``tb_formal_fine``) drives one harness for each column,
each on its own channel, with the same stimulus, checks the stimulus
against the rules, and checks the three properties and the 14 invariants.
``fine_1`` runs 100,000 cycles at the size of the proof. ``fine_2`` reads
the registers slowly against many edges, beyond the load limit, so many
bunches are completed late. ``fine_wide`` (``tb_formal_fine_wide``) runs
the harness at 4 columns, 4 registers, a stream of 2 and the write queue of
the design. Each run reports its messages, edges, markers, completions,
drains and resets, and the stamps written, dropped and cleared in the
watched columns, and fails if it saw too few.

Conversion drain and gain pick
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal_wilk_drain`` takes ``gr_wilk_drain`` alone at 2 channels. Every
input is free in every cycle: the mode, the time source, the shift, the
codes, fired, timeout and stuck flags of both capture banks, the copy into
the hold bank, the clear and the mark of the switch tick, the issue of any
existing channel, the column end and the move. The only assumption is that
an issued channel exists. The harness keeps its own copy of the hold bank,
of the channels that had fired at the switch mark and of the drained
channel, converts the Gray codes bit by bit from the top, and states the
rules of the specification over every code and flag value:

* ``p_code`` and ``p_other``: the charge is the code of the bank that the
  gain bit names and the other code that of the other bank, both at 12-bit
  weight, and in EXTERNAL the other code is 0 and the charge the high gain's;
* ``p_gain``: AUTO picks the low gain exactly when the high-gain comparator
  timed out or had not fired at the switch mark, HIGH and LOW pick their
  gain, and EXTERNAL sends ``i_gain``;
* ``p_flags``: the timeout flag is that of the picked gain (and of the time
  run), and the stuck flag that of either gain in a dual mode;
* ``p_count``: ``o_cnt_gain_low`` pulses one cycle after a channel moves in
  AUTO with the low gain, and only then.

The code checks start after the first copy into the hold bank, whose codes
have no reset. ``q_follow`` and ``q_hold`` tie the harness's copies to the
drain's registers for the induction. The proof does not cover the switch
tick itself, which ``gr_wilk_run`` derives from ``SWITCH`` and the
resolution. The unit runs ``wilk/gain_switch_*`` check that tick at every
resolution.

The simulator twin ``tb_formal_wilk_drain`` (run ``wilk_drain_1``) drives
the harness at 64 channels with random inputs for 20,000 cycles, copies the
hold bank on its first edges, and fails if it saw no AUTO pick of either
reason, no high pick in AUTO, no low gain in EXTERNAL, no low-gain count or
no reset.

Triplicated register and upset count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal_cfg_tmr`` takes two ``gr_cfg_tmr`` registers of 3 bits with their
write strobes and data free. The copy flop is replaced by a model with the
ports of ``gr_cell_tmr`` and an extra upset input
(``dv/formal/formal_cfg_cell.sv``), so that every bit of every copy can be
flipped at any edge. The only assumption is that no bit is upset in two
copies at the same edge, which covers a single upset, upsets at consecutive
edges and several upsets of different bits in one edge. The harness ORs the
two disagreement outputs into one flop, passes it through a second flop and
steps a count, as ``gr_cfg`` does, and proves that:

* the voted value always equals the value last written;
* a write with no upset at its edge loads all three copies;
* the disagreement of the group is set exactly in the bunch clock after an
  edge with an upset;
* the count steps exactly two flops later, once for each edge with an
  upset, and a write alone never counts.

The OR, the two flops and the counter are the harness's model of the chain,
not the flops of ``gr_cfg``, so a fault there is left to the ``cfg`` runs.

Signature compare
~~~~~~~~~~~~~~~~~

``formal_cfg_sig`` takes ``gr_cfg_sig_compare`` at 32 bits with every input
free: the results and their valid strobes, the reference, the enable, the
suspension and the resumption. It proves that a pass equal to the
reference or a pass after a right pass never declares a fault, that two
compared passes in a row with the same wrong value always declare, that
nothing is declared while the compare is suspended or disabled or on the
first pass after a resume, and that the count step equals a declaration
while the compare is not already faulty, so a lasting fault counts once.
The status bit of ``gr_cfg_sig`` and the counter of ``gr_cfg_counters``
take the fault and count outputs and are not in the proof. A resume has
priority over a suspension in the same bunch clock, and the proof states
the rules with that order.

Both jobs prove at induction depth 6 in about a second. Their simulator
twins ``tb_formal_cfg_tmr`` and ``tb_formal_cfg_sig`` (runs ``cfg_tmr_1``
and ``cfg_sig_1``) drive the same harnesses with random inputs for 20,000
cycles. The twin of the register uses the real copy flop and flips a copy
with a short force and release.

Train map reader
~~~~~~~~~~~~~~~~

``formal_map_reader`` takes ``gr_evb_map_reader`` of the train build at 2
channels and 2 columns, with its 4-word output buffer. The harness holds a
model of the map RAM with the timing of ``gr_evb`` (one edge for the
registered request, one for the read). The map, its RAM contents, the start,
the drop level, the abort, the reset and the uplink ready are free. The map
starts only on an idle reader and is held while ``o_busy`` is high, as the
writer ensures. The harness counts the words issued and the words taken by
the FIFO in each map, and notes a drop when ``i_drop`` rises while the
reader still issues words of the map and this cycle's issue is not the map's
own eof.

.. list-table:: Map reader properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - ``p_busy``
     - ``o_busy`` is high from the start to the word with ``eof`` that the
       FIFO takes, so every map ends with exactly one such word.
   * - ``p_quiet``
     - No word is offered and no RAM read is made outside a map.
   * - ``p_word``
     - Every word taken is the map's word of its place (header, end of
       event, BCID words, then time and charge words per column) up to the
       eof. After a drop, the word after those already issued is
       ``{sof 0, eof 1, data 0}``. A rise while idle or after the map's own
       eof is no drop, so that map and the next are checked whole.
   * - ``p_no_read``
     - No RAM read follows the cycle of a drop.
   * - ``p_drop_bound``
     - With ready high from the drop on, the eof word leaves within 4 edges.
   * - ``p_progress``
     - With ready high, a word leaves at least every 4 edges while a map is
       open.

The invariants ``q_item``, ``q_s1``, ``q_s2`` and ``q_buffer`` tie the issue
side, the two RAM stages and the buffer to the harness's word count.
``q_stall`` and ``q_drop_time`` give the edges still needed by the next word
and by the eof of a cut map. The proof closes at length 1. It runs on
``bitwuzla``, which was about ten times faster than ``yices`` on a draft of
the harness.

The simulator twin ``tb_formal_map_reader`` (run ``map_reader_1``) drives
the harness at 4 channels and 3 columns for 20,000 cycles, with ready high
for long stretches. It fails if it saw no whole map, no cut map, no cut map
with ready high throughout, no rise while idle, no rise after the own eof,
no rise in the cycle of the own eof or no reset. Seed 1 gave 504 whole and
231 cut maps, and the longest end of a cut map took the full 4 edges.

Planted faults
~~~~~~~~~~~~~~

``dv/formal/faults.tsv`` lists deliberate test bugs. Each row gives a file,
a line of text and its replacement, the harness run that must fail and the
assertion message it must fail with. ``make formal-faults`` applies each row to
a copy of the tree under ``build/formal_faults``, runs the named run in the
simulator and passes only if that run fails with that message. It first runs
the same runs on the unchanged tree, which must pass. It takes about 30
seconds and runs in ``make ci``.

The proofs see most of these faults too. ``queued_number`` and
``reset_flag_lost`` fail ``formal_l1m_order`` at step 4, ``reset_flag_kept``
at step 5, and ``release_taken``, ``release_sent`` and the four chain faults
leave ``formal_l1m_colmgr`` and ``formal_dchain`` unproved.
``unknown_number`` needs a full overflow FIFO, so of the bounded jobs only
``formal_l1m_order_full`` sees it, at step 49. The ten accept-order faults
(the first four rows and the six from ``queue_tail`` on) leave
``formal_l1m_order_small`` unproved, because its induction step fails, and
``q_held`` is the assertion that fails for
``reset_flag_kept`` and ``flag_owed_twice``. A bounded run of that harness
at its small size and depth 10, which no target runs, shows
``flag_owed_twice`` and seven of the other nine as a failed property within 7
steps. For ``unknown_number`` and ``record_count`` it gave no answer within
400 s. The six link faults leave ``formal_tplink`` unproved, because its
induction step fails.
The three fine stamp faults leave ``formal_fine`` unproved, because its
induction step fails, on ``p_owned``, ``p_cleared`` and ``q_held`` in
turn. A bounded run of that harness at its small
size, which no target runs, shows them as failed properties at steps 8, 9
and 14. The four drain faults leave ``formal_wilk_drain`` unproved, because
its induction step fails, on ``p_gain`` and ``p_flags``, ``p_other``,
``p_flags`` and ``p_count`` in turn. The two map reader faults leave
``formal_map_reader`` unproved, on ``q_item`` and ``p_no_read``.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 20 50 30

   * - Fault
     - Change
     - Caught by
   * - ``unknown_number``
     - a record beyond the overflow FIFO repeats the previous number
     - ``a_order``, ``a_follow``
   * - ``queued_number``
     - a queued event stores its number plus one
     - ``a_order``, ``a_follow``
   * - ``reset_flag_lost``
     - a handshake that loses no accept no longer sets the ``soft_reset``
       flag
     - ``a_reset_flagged``
   * - ``reset_flag_kept``
     - a handshake that loses an accept leaves the flag on the next event
       written instead of the next accept
     - ``a_reset_flagged``
   * - ``release_taken``
     - the columns of every accept are released, not only of an overflow
     - ``a_sent_held``
   * - ``release_sent``
     - a cut releases the columns already streamed
     - ``a_release_held``
   * - ``token_early``
     - end-readout pulses eight bits before the end of the record
     - ``a_one_driver``
   * - ``limit_late``
     - a map word is admitted one edge past the hold limit
     - ``a_end_after_token``
   * - ``token_under_hold``
     - a chip takes the token during a soft-reset hold
     - ``a_token_bound``
   * - ``queue_tail``
     - the queue tail skips the slot of a new CONFIG entry
     - ``a_queue``
   * - ``record_count``
     - the count of the overflow FIFO ignores a record taken out
     - ``a_records``
   * - ``record_extra``
     - the stream writer leaves the overflow phase one record late
     - ``a_stream``
   * - ``accept_with_cfg``
     - an accept in the bunch of a CONFIG entry is not queued
     - ``a_pending``
   * - ``stored_number``
     - a stored overflow record keeps its number plus one
     - ``a_watch``
   * - ``flag_owed_twice``
     - the flag stays owed after an accept has stored it
     - ``a_held``
   * - ``stale_tag``
     - the link compares only the six tag bits that pick the entry
     - ``a_tagged``
   * - ``repeat_sent``
     - the link takes every bunch as later than the last one described
     - ``a_once``
   * - ``bcid_slot``
     - the BCID history stores each BCID one slot late
     - ``a_bcid``
   * - ``fill_late``
     - the first word after a start comes one bunch late
     - ``a_steady``
   * - ``word_disabled``
     - the link describes bunches while ``ENABLE`` is clear
     - ``a_idle``
   * - ``word_in_reset``
     - a reset edge loads the next word instead of the idle word
     - ``a_reset_idle``
   * - ``owner_same_cycle``
     - a write ignores a message for its column in the same cycle
     - ``a_owned``
   * - ``valid_kept``
     - a column message keeps the valid bits of its column
     - ``a_cleared``
   * - ``point_early``
     - a bunch's completion starts when the reference of the next bunch is
       paired, not of the bunch after it
     - ``a_drain_complete``
   * - ``pick_no_timeout``
     - AUTO ignores a high-gain timeout and picks by the switch mark alone
     - ``a_gain``
   * - ``other_bank``
     - the other code is taken from the bank of the picked gain
     - ``a_other``
   * - ``held_timeout``
     - an interpolator column takes the high gain's timeout from the hold
       bank instead of the capture bank
     - ``a_gain``
   * - ``count_at_end``
     - a column end in AUTO counts a low pick
     - ``a_count``
   * - ``cut_at_own_eof``
     - a rise of the drop in the cycle of the map's own eof still ends the
       map with a second eof word
     - ``a_quiet``
   * - ``read_after_cut``
     - the end word of a cut map makes a RAM read
     - ``a_no_read``

Equivalence of the routed netlists
----------------------------------

``make pnr`` ends by proving the routed netlist of each top (``6_final.v``)
equal to its RTL with the equivalence checker. To repeat the proof on the
netlists of the last ``make pnr``, run:

.. code-block:: sh

   make equiv

The reference is written from the RTL by synthesis with the RAM macros kept
as library cells, so the macros are compared at their pins. Registers are
not paired one to one. The proof is one way: whatever state the routed
netlist powers up in, the RTL has a state from which it gives the same
outputs for every input sequence on both clocks. Glitches on clocks and
resets and on the paths between the clocks are not looked for. Only a proof
passes, and a difference or no answer within the time budget (one hour by
default, ``EQUIV_BUDGET_S``) fails the target. In ``make pnr`` the proof of
``gr_cont_top`` with automatic gain selection took 1,528 s on four threads
while other jobs kept the machine's eight cores busy. With the fine time
stamps alone it took 632 s on three threads.

Negative control
~~~~~~~~~~~~~~~~

To check that the proof rejects a changed netlist, one gate was changed in a
copy of the routed netlist of ``gr_cont_top`` kept under ``build/``, outside
the tracked files, and the copy was given to the same proof. The gate is an
AND2 in the fast-command decoder, on the path from the command register
``code_r`` to the calibration-pulse register ``cal_pulse_r`` (instance
``_104190_`` of the layout of ``make pnr``), and it became an OR2. With
calibration pulses enabled, the changed netlist pulses ``o_cal_pulse`` on
18 command codes that carry no calibration pulse, the all-zero code among
them.

.. list-table:: Negative control
   :header-rows: 1
   :widths: 40 30 30

   * - Netlist
     - Outcome
     - Run time
   * - routed ``gr_cont_top``, unchanged copy
     - proved equal
     - 88 s
   * - same copy with the AND2 changed to an OR2
     - rejected, difference at ``o_cal_pulse`` at step 4 of the trace
     - 947 s

Both runs used three threads on the eight-core machine while other jobs
were running. The change is not part of ``make pnr``, because its instance
name changes with every layout.

Coverage
--------

``make coverage`` builds the testbench of every unit folder under
``dv/units`` in Verilator with line coverage, runs every line of each
``tests.txt`` but the top-level runs listed in ``dv/simulator_only.txt``,
and merges the coverage files of all runs. The listed runs reach nothing
that the others miss and run in the simulator alone. With any run listed,
the target also fails when a line or branch outside the exclusions is not
reached. ``JOBS`` sets how
many runs go at once. The line and branch figures count the RTL under
``rtl/`` alone, summed over every instance. The target fails when:

* fewer than 90 % of the lines or of the branches are covered;
* a cover point of the test plan is printed by no run or stays at 0, or a
  testbench prints a cover point that no run reaches;
* an exclusion has no reason, its anchor matches no line or several, or the
  runs that start from reset reach every coverage point of the lines it
  names (a run with ``+random_state`` may pass through an excluded default
  arm before its first reset edge);
* a run leaves no coverage file, or an RTL module is in no unit's file list.

The figures per unit and per file and the uncovered lines are written to
``build/coverage/summary.txt``, the cover-point counts to
``build/coverage/cover_points.txt``, and the annotated sources to
``build/coverage/annotated``.

Exclusions
~~~~~~~~~~

Every ```ifndef SYNTHESIS`` block is left out, because it holds the
assertions and their helper logic. Any other line left out is listed in
``dv/coverage_exclusions.txt`` with its reason, one exclusion a line:

.. code-block:: text

   rtl/core/gr_wilk_run.sv | default: state_nxt = ST_IDLE; | default arm: state_r steps only between the five named states

The middle field is text of the excluded line, so the exclusion follows the
line when the file is edited. When the text occurs more than once, name a
label line before it (``ST_END: begin >> default: begin``). A trailing
``+N`` adds the N lines that follow. Only lines that no legal stimulus can
reach are excluded:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Kind
     - Exclusions
     - Why no legal stimulus reaches them
   * - Default arm of a state machine
     - 13
     - the state register leaves reset in a named state and steps only
       between named states
   * - Entry the core stream never carries
     - 3
     - ``gr_wilk`` and ``gr_ped`` send only the named core tags, every column
       follows its EVENT entry, and a map holds only its own columns
   * - Clamp above the legal range
     - 3
     - ``gr_cfg_regs`` limits the resolution code to 12 bits, and no record
       takes 65,535 bunch clocks
   * - Column above the build
     - 2
     - ``gr_l1m`` reads only columns that ``gr_colmgr`` committed
   * - Commit during a cut of the train event
     - 1
     - no column commits once the train event is queued

Cover points
~~~~~~~~~~~~

A testbench prints each of its cover points at the end of a run as
``cover <name>: <count>``, and ``make coverage`` adds the counts of the
unit's runs. ``dv/cover_points.txt`` lists the cover points of the test plan:
those of the column manager, matching and trigger-primitive testbenches,
the corner cases of the requirements at each top, and the events lost to
soft resets at the continuous top. The corner cases are counted by
``tb_cover_cont`` and ``tb_cover_train``, which the file lists of
``cont_top`` and ``train_top`` bind into ``gr_cont_top`` and
``gr_train_top``. They watch ports of the top and of the units inside the
core, and ``tb_cover_cont`` also reads the pulse state of each channel of
``gr_tp``. In the train testbench each of the four chips counts its own cases,
and the counts are added. The receiver ``tb_uplink_rx`` counts the soft-reset
points from the frames on ``o_up_data`` alone.

.. list-table::
   :header-rows: 1
   :widths: 22 12 44 22

   * - Cover point
     - Build
     - Counted when
     - Reached by
   * - ``veto_new_hit``
     - both
     - a bunch with a valid hit is decided while the noise veto sampled in
       that bunch is high, during a run or an acquisition
     - ``veto``, and in the train build ``saturation`` and
       ``first_access``
   * - ``window_bcid_wrap``
     - continuous
     - an accept is taken whose first window bunch lies before the bunch in
       which the BCID wraps to 0
     - ``bcid_wrap``, ``latency_255``, ``loss_short``
   * - ``window_resync``
     - continuous
     - an accept is taken whose first window bunch lies before a RESYNC
     - ``resync_latency``
   * - ``resolution_in_flight``
     - continuous
     - a load changes the resolution while the accept queue holds an entry
       or a column is in the core
     - ``resolution``
   * - ``saturation_mid_train``
     - train
     - the column manager raises saturation while the train still acquires
     - ``saturation``, ``full``
   * - ``resolution_next_train``
     - train
     - a ramp starts at another range than the ramp before it
     - ``resolution``, ``cmp_faults``
   * - ``cmp_never_fires``
     - both
     - a column leaves ``gr_wilk`` with its timeout flag
     - ``cmp_errors``, and in the train build ``cmp_faults``,
       ``hold_limit`` and ``sreset_bunch``
   * - ``sreset_accepts_lost``
     - continuous
     - the receiver finds a frame of a soft-reset window missing
     - ``sreset_bunch_accepts``, ``sreset_core_accepts``,
       ``sreset_ecr_accepts``
   * - ``sreset_flag_after_gap``
     - continuous
     - ``soft_reset`` arrives on the first frame after the last one lost in
       a window
     - ``sreset_bunch_accepts``, ``sreset_core_accepts``,
       ``sreset_ecr_accepts``
   * - ``sreset_queued_kept``
     - continuous
     - a frame of a window arrives between two gaps, an event queued before
       a core soft reset and sent after it
     - ``sreset_core_accepts``, ``sreset_ecr_accepts``
   * - ``sreset_frame_cut``
     - continuous
     - a frame of a window arrives cut by a core soft reset
     - ``sreset_core_accepts``, ``sreset_ecr_accepts``
   * - ``sreset_below_expected``
     - continuous
     - a frame sent while a soft reset is pending is numbered below the
       expected one
     - ``ecr_sreset``, ``sreset_ecr_accepts``
   * - ``tp_tot_saturated``
     - continuous
     - a channel of ``gr_tp`` closes at its 255th high sample and its
       discriminator is still high at the next one
     - ``tp_random``, ``tp_energy``, ``tp_latency``, ``tp_sreset_bunch``,
       ``tp_sreset_core``
   * - ``tp_exponent_0`` to ``tp_exponent_11``
     - continuous
     - a sum field other than 0 with that exponent leaves on ``o_tp_data``
       outside a bunch reset
     - 0 to 7 ``tp_random``, 8 and 9 ``tp_energy``, 10 and 11
       ``tp_one_cell``

The trigger-primitive receiver ``tb_tp_rx`` counts its own cover points
from the words it checks:

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Cover point
     - Counted when
     - Reached by
   * - ``tp_lost_flagged``
     - a word with the error bit and a sum other than 0
     - ``tp_loss``
   * - ``tp_sum_saturated``
     - a sum field holds code ``5F``
     - ``tp_one_cell``
   * - ``tp_missing_words``
     - an error word is taken inside the window of a core soft reset
     - ``tp_sreset_core``
   * - ``tp_idle_after_reset``
     - an idle word is taken inside the window of a bunch soft reset
     - ``tp_sreset_bunch``
   * - ``tp_latency_grown``
     - a word describes a bunch that is not later than the bunch before
     - ``tp_latency``
   * - ``tp_edge_window``
     - a word depends on a leading edge inside the ambiguity window
     - ``tp_energy``

The largest sum, 16,383, compresses to exponent 11, so the exponent field
never carries 12 to 14 and holds 15 only in the idle word. ``tp_exponent_0``
counts the sums of 1 to 7, which are sent exactly.

The continuous build has no trains, so saturation mid-train is a train
case. The train build takes no accepts and has no window, so both window
cases belong to the continuous build. In the train build the resolution is
loaded at the rise of start-acquisition, which a chip takes only in IDLE or
DONE, once the previous train has been converted and read out. No event is
in flight then, so ``resolution_next_train`` checks instead that the next
train converts at the new resolution.


Automatic gain selection at the top
-----------------------------------

The gain runs drive ``gr_cont_top`` with a high-gain and a low-gain sample in
every capture and compare every frame, counter and pin with the model, which
applies the rules of "Automatic gain selection" in ``doc/interface.rst``.
Generate the cases and run them with:

.. code-block:: sh

   python3 dv/model/gen_gain_cases.py --out dv/tests/cases --model-out build/model
   make test-unit UNIT=cont_top RUNS=gain_switch,gain_modes

Dual samples
~~~~~~~~~~~~

Two stimulus lines give both samples of a channel. Their fields are read as
for ``amem``, with the low-gain sample and its delay after the high-gain
sample.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Keyword
     - Fields (``$sscanf``)
     - Meaning
   * - ``amdualdef``
     - ``%d %f %f %f %f %f %f``
     - channel, high-gain sample, its delay, low-gain sample, its delay, time,
       time delay: the values stored in every capture from this bunch on
   * - ``amdual``
     - ``%d %f %f %f %f %f %f``
     - as ``amdualdef``, for the capture of this bunch only

An ``amem`` or ``amdef`` line stores its charge and delay as both samples,
so the runs without the new lines see no change. ``tb_amem`` also keeps the
``i_gain`` bits of each capture. ``tb_cmp`` reads ``o_rd_dual`` at each ramp
start. While it is 1, ``i_cmp`` fires from the high-gain sample and
``i_cmp_low`` from the low-gain sample, each at ``v + d`` core periods with
its own delay, as under `Analog memory and comparators`_. A negative sample
is stuck, a sample of 4096 or more never fires, and ``i_cmp_low`` falls in
the ramp reset. While ``o_rd_dual`` is 0, ``i_cmp`` compares the sample of
the captured gain bit (the high-gain sample for a 1) or the time, and
``i_cmp_low`` takes a new random level every 0.7 to 9 ns, which the chip must
ignore. The train testbench uses the same two models.

The frames and records show only the code of the picked gain, so both tops
also check every capture of both banks of ``gr_wilk`` where it is made.
``tb_cmp.sv`` binds a checker into ``gr_wilk`` of every chip, and ``tb_cmp``
hands it the samples and ``R`` of each run at the ramp start. For each
channel that a bank captures, the checker takes the stored value ``v`` at
``R`` bits of the sample on that bank's comparator and fails the run
unless:

* the code ``c`` satisfies ``|c - v| <= 1`` for ``0 <= v <= 2^R - 2``;
* the code is at least ``2^R - 3`` for a larger value;
* a negative sample gives code 0 with the stuck flag;
* the low-gain bank captures only in a dual run.

The checker prints how many captures of each bank it checked. It is not
bound in the gate-level runs of ``make gates``, whose netlists have no such
hierarchy.

``columns.txt`` has a fourth field, the ``MODE`` of the column's CONFIG
entry. Every run fails when ``o_rd_dual`` changes while ``o_ramp_reset`` is
low, when it is 1 between ``i_rst_n`` and the first ramp reset, or when at a
ramp start it is not 1 for the charge run of a column in AUTO, HIGH or LOW
and 0 for every other run. The frames are compared as under `Comparing
frames`_, so the gain bit of each channel word must equal the model's pick and
its code must lie within one LSB of the picked gain's sample.

Front end of the generator
~~~~~~~~~~~~~~~~~~~~~~~~~~

``gen_gain_cases.py`` draws for each channel a high-gain pedestal of 160 to
320 LSB, a low-gain pedestal of 80 to 200 LSB and a gain ratio of 6 to 12,
and lists them in the header of the stimulus file. Each hit has a charge,
from which it computes the low-gain sample (pedestal plus charge) and the
high-gain sample (pedestal plus ratio times charge). A sample is written at
the nearest value whose code is exact at every resolution (see
``stored_value`` in ``gr_stim.py``), a code next to ``SWITCH`` at the value
whose code is exact at the column's resolution, and a sample from 4,064 LSB
on as one that never fires. The model's pick is therefore exact, also within
one LSB of ``SWITCH``, and no run has to accept either pick.

The model counts ``CNT_GAIN_LOW`` when it builds the event, as the fault
counters. The generator fails a case whose soft-reset window holds a column
that picks the low gain, because such a count depends on when the reset
lands. Status bit 9 of a statistics run clears at the next start, as bit 3
does.

Runs
~~~~

Each run has its own seed in ``dv/units/cont_top/tests.txt``, and each
reads ``CNT_GAIN_LOW`` at its end.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - What it covers
   * - ``gain_switch``
     - AUTO at 8 to 12 bits with ``SWITCH`` on the 8-bit step (0xA00) and off
       it (0xA05), four channels each at the code one below the level, at it
       (or the first code above it) and one above, the other channels spanning
       both gains
   * - ``gain_overflow``
     - AUTO with the reset ``SWITCH``, high-gain overflows with the low gain
       in range (no fault) and overflows of both gains (``conv_timeout``),
       then ``SWITCH`` 0xFFF above the full-scale code at 10 bits and equal to
       it at 12 bits, with codes two below full scale picked high
   * - ``gain_cmp_faults``
     - a stuck comparator and one that never fires on each gain and on both,
       in AUTO, HIGH and LOW, then ``SWITCH`` 0, which picks the low gain for
       a stuck high gain as well; the fault counters count columns
   * - ``gain_modes``
     - the same charges in EXTERNAL (with ``i_gain`` choosing the sample),
       AUTO, HIGH and LOW, ``GAIN_CTRL`` written with bits 3:2 set and read
       back
   * - ``gain_random``
     - random hits in AUTO at 10 bits, window 1, with charges spanning both
       gains and channel defaults moved in traffic
   * - ``gain_mode_change``
     - the mode changed at RESYNCs with events queued on both sides, alone and
       with the resolution at the same boundary, each event converted with
       its own CONFIG entry
   * - ``gain_stats``
     - a low-gain and a high-gain statistics run in AUTO, where pedestal
       events pick the high gain, then subtraction of both gains with the
       measured pedestals and picks on both sides
   * - ``gain_stats_abort``
     - a run that a RESYNC repeating AUTO leaves going, a run aborted by AUTO
       to EXTERNAL at an unchanged resolution (bit 9), one aborted by a mode
       and a resolution change at one boundary (bits 3 and 9), and one
       aborted by HIGH to LOW
   * - ``gain_suppression``
     - AUTO with subtraction and suppression of both gains, thresholds that
       differ per channel and gain, each channel below and above the
       threshold of the gain it picks, and a stale high-gain entry that flags
       only the events that pick it
   * - ``gain_sreset_bunch``, ``gain_sreset_core``
     - each soft reset in AUTO with hits up to the write (for the core, a
       column in conversion), an accept and a hit in the first bunch after
       the handshake, ``GAIN_CTRL`` read as soon as the bus is free, and the
       first event after the reset converted in AUTO with both gains picked
   * - ``gain_interp``
     - AUTO with the interpolator as the time source, random hits with
       bubbles and charges spanning both gains

Cover points
~~~~~~~~~~~~

``tb_cover_cont`` counts these from the entries that leave ``gr_wilk`` and
from the comparator pins, and ``tb_cont_top`` counts the statistics points
from the status reads it has checked against the model.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Counted when
     - Reached by
   * - ``gain_external_columns`` to ``gain_low_columns``
     - a column leaves ``gr_wilk`` in that mode
     - ``gain_modes``, ``gain_cmp_faults``
   * - ``gain_below_switch_8`` to ``_12``
     - AUTO picks the high gain for a high-gain code one LSB or less below
       ``SWITCH`` at that resolution
     - ``gain_switch``
   * - ``gain_at_switch_8`` to ``_12``
     - AUTO picks the low gain for a high-gain code at ``SWITCH`` or less than
       one LSB above it
     - ``gain_switch``
   * - ``gain_high_timeout_low``
     - AUTO picks the low gain for a high-gain timeout, the low gain in range
     - ``gain_overflow``, ``gain_random``
   * - ``gain_both_timeout``
     - AUTO picks the low gain with both comparators timed out
     - ``gain_overflow``, ``gain_cmp_faults``
   * - ``gain_stuck_high``, ``gain_stuck_low``
     - a comparator of that gain is high when a dual ramp starts
     - ``gain_cmp_faults``
   * - ``gain_stats_auto_low``, ``gain_stats_auto_high``
     - a status read shows a statistics run of that gain started in AUTO
       done without an abort
     - ``gain_stats``, ``gain_stats_abort``
   * - ``gain_stats_mode_abort``
     - a status read shows an abort with bit 9
     - ``gain_stats_abort``
   * - ``gain_mode_in_flight``
     - a load changes the mode while the accept queue holds an entry or a
       column is in the core
     - ``gain_mode_change``

Model self-tests
~~~~~~~~~~~~~~~~

``test_model.py`` checks the pick and the flags of each mode, the reset and
the read-zero bits of ``GAIN_CTRL``, the picks, mode field and
``CNT_GAIN_LOW`` of an AUTO frame with a masked and a suppressed channel,
HIGH and LOW adding no count, the mode of an event accepted before a change,
the statistics samples of each mode, and the aborts by a mode change.

Readback signatures at the top
------------------------------

The signature runs drive ``gr_cont_top`` with upsets of the triplicated
registers, flips of the tables and of the signature state, and the accesses
of "Readback signatures and upset counters" in ``doc/interface.rst``. Every
frame is compared with the model as in every other run, so a single upset
must leave every output unchanged. Each run ends by reading the 32 bytes
from ``CNT_SEU_REG`` to ``TAB_CRC_REF`` in one read. Generate the cases and
run them with:

.. code-block:: sh

   python3 dv/model/gen_sig_cases.py --out dv/tests/cases --model-out build/model
   make test-unit UNIT=cont_top RUNS=sig_upsets,sig_double_reg

Signature model
~~~~~~~~~~~~~~~

``dv/model/gr_sig_model.py`` holds the register rows, the register and table
images, the compare, the shadow check and a timeline of the feature that is
stepped per bunch clock. The continuous model and the train model both use
it. ``gr_model.py`` feeds the timeline with the I2C transactions of the
stimulus, the phase boundaries, every table write with the table image after
it (indirect writes of targets 0 and 3, statistics finalizations, flips), the
core soft resets, the upsets, and the flips and deposits of the stimulus.

The timeline runs twice. The first run takes every time that the
specification or the testbench leaves open at its earliest, starts the
register walker in bunch 1 and makes each table pass 1,160 core cycles with
a crossing of 2 bunch clocks. The second takes every time at its latest,
starts the walker in bunch 3 and makes each pass 1,200 core cycles, plus
144 cycles for each converted column, with a crossing of 4 bunch clocks. A
read byte of the feature is compared only where both runs give the same
value at its fetch, and ``summary.txt`` lists every byte left open.

.. list-table:: Times the timeline takes from the stimulus (bunch clocks)
   :header-rows: 1
   :widths: 40 30 30

   * - Event
     - Earliest
     - Latest
   * - ACK of data byte ``i`` of a write starting at ``s``
     - ``s + 24 + 900 (i + 2) + 800``
     - 60 later
   * - STOP of an ``n``-byte write
     - ``s + 24 + 900 (n + 2) + 76``
     - 8 later
   * - fetch of byte 0 of a read
     - ``s + 2,724``
     - 8 later
   * - fetch of byte ``k`` of a read
     - ``s + 2,776 + 900 k``
     - 8 later
   * - indirect table write
     - its STOP
     - 1,000 later
   * - statistics finalization
     - the accept that fills the last bucket
     - 3,000 later
   * - boundary deferred to a STOP
     - the request
     - the model's apply time

A field of several bytes is taken at the fetch of its lowest byte when the
read starts there, as the chip latches it. The pass counts are checked as
ranges that ``sig.txt`` gives (``range <start> <address> <bytes> <low>
<span>``), modulo the size of the field. ``REG_CRC_PASSES`` lies within the
counts of both runs widened by 2 passes, plus 2 for each write that held the
walker before the read, because the ACK of its first image byte is known
only to 60 bunch clocks. ``TAB_CRC_PASSES`` lies within the counts of both
runs widened by 2. A range of 255 or more is not checked and is noted. An
upset less than 0.5 ns from a bunch edge may settle too late to count, so
the early run counts it and the late run does not, and its counter is
checked as a range of the two.

After ``i_rst_n`` in traffic (``+reset_at``) the testbench replays the
stimulus some bunches after the release, and the walkers go on in the
meantime. A ``passes`` line of ``sig.txt`` gives the length of a register
pass and the shortest and longest table pass with the port idle (40, 122
and 130 bunch clocks), and the testbench widens each pass-count range of the
replay by the passes that fit into that span.

The model follows the voted value after a double upset of any register,
which it flips in its own register file. It follows a double upset of a
shadow only for bits 47:0 of ``BX_SHADOW`` (``FE_SETTLE``, ``ADC_SETTLE``
and ``HOLD_LIMIT``), which the continuous build never uses, and fails a case
with any other. A double upset near a bunch edge is refused as well.

The references are suspended from the ACK of their first byte to the STOP
of their transaction, which resumes them, and ``SHADOW_ERR`` is set again in
every bunch clock in which a difference outside its window lasts. The
specification leaves both open, and the model follows the configuration
unit.

Stimulus lines
~~~~~~~~~~~~~~

Offsets count from the rising edge that starts the bunch, as for ``disc``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Keyword
     - Fields (``$sscanf``)
     - Meaning
   * - ``upset``
     - ``%s %d %d %f``
     - target, bit, copies (a mask of one or two of the three copies) and
       offset. The target is a field of the register file (``CTRL`` to
       ``IND_DATA``, ``CRC_CTRL``, ``REG_CRC_REF``, ``TAB_CRC_REF``),
       ``TP_CTRL``, ``FINE_CTRL``, ``GAIN_CTRL``, or a shadow
       (``BX_SHADOW``, ``CORE_SHADOW``, ``CTRL_APPLIED``, ``TP_SHADOW``). The
       bit numbers the copy's flop.
   * - ``pedflip``
     - ``%d %d %f``
     - table index, bit and offset: the bit of the entry is inverted in the
       table RAM
   * - ``tpflip``
     - ``%d %d``
     - index and bit of a trigger-primitive setting, numbered as indirect
       target 3 reads it: the setting flop is inverted at the first falling
       core edge after the middle of the bunch
   * - ``walkflip``
     - ``%d %f``
     - bit and offset: the bit of the register walker's CRC state is
       inverted
   * - ``msgflip``
     - ``%d``
     - bit: the signature bit of the next message that the table crossing
       takes from the middle of the bunch on is inverted while the crossing
       holds it
   * - ``setcount``
     - ``%s %d``
     - counter of this feature and value, deposited at the middle of the
       bunch

The testbench forces each flipped value for 1 ps and releases it, so a
register copy holds it until the next bunch edge writes the voted value
back, and the walker state, the crossing's data register and the counter
until their next load. A message flip waits for the toggle of the
crossing's request, which loads the data register, and flips 1 ps later,
two bunch edges before the bunch side can copy it. The table RAM and the
settings of ``gr_tp`` are written directly. Each flip and upset is started
from the stimulus line, so nothing is done in bunches without one. While it
flips a setting of ``gr_tp``, the testbench holds off that unit's assertion
``a_change_reported`` for four core cycles, because an upset changes the
settings without the write report that the assertion expects.

Runs
~~~~

Each run has its own seed in ``dv/units/cont_top/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - What it covers
   * - ``sig_upsets``
     - both checks enabled with their references, 40 single upsets drawn at
       random over the register fields and the shadows in traffic, each one
       count in its group, no status and every frame as the model's
   * - ``sig_two_upsets``
     - two register copies in one bunch (one count), a register and a shadow
       in one bunch (one count each), the same register in consecutive
       bunches (two counts), and an upset 0.4 ns and one 0.2 ns before an
       edge, each adding at most one
   * - ``sig_double_reg``
     - two copies of ``BC0_OFFSET`` bit 10 with the register check on:
       ``REG_CRC_ERR`` read at 128 bunch clocks after the upset, one
       ``CNT_REG_CRC_ERR``, the new ``REG_CRC`` and the flipped register
   * - ``sig_double_shadow``
     - two copies of ``HOLD_LIMIT`` bit 5 in the bunch shadows:
       ``SHADOW_ERR`` read 6 bunch clocks after the upset, one
       ``CNT_SHADOW_ERR``, no register fault
   * - ``sig_walker``
     - both checks on, six flips of the register walker's state and four of
       results waiting in the table crossing, no fault and the right
       signatures at the end
   * - ``sig_ped_flip``, ``sig_tp_flip``
     - a pedestal entry and a trigger-primitive setting flipped with the table
       check on: ``TAB_CRC_ERR`` read 400 bunch clocks after the flip, one
       count, the flipped value read back through the indirect window
   * - ``sig_settings``
     - the register check on while an 8-byte ``CH_MASK`` write holds the
       walker, ``RATE_WINDOW`` and a RESYNC, then the reference written
       afterwards (no fault), then a reference in two transactions whose
       first half declares one fault, and a clear of ``CRC_STATUS``
   * - ``sig_stats``
     - both checks on through a statistics run of 16 channels, then the new
       table reference taken from the model's table (no fault)
   * - ``sig_load``
     - both checks on under a column every 160 bunch clocks at 8 bits with 40
       channels, pass counts read in the load and after it
   * - ``sig_sreset``
     - each soft reset in traffic with both checks on, the feature read as
       soon as the bus is free after each, no fault and the signatures
       unchanged
   * - ``sig_reset``
     - ``sig_sreset`` with ``i_rst_n`` pulled in traffic after the checks
       are enabled; after ``CHIP_ID``, the first read after the reset finds
       the counters, ``CRC_CTRL``, ``CRC_STATUS`` and the references at 0
       (``+probe_sig``)
   * - ``sig_saturation``
     - every counter deposited near 65,535 and driven past it by upsets,
       double upsets and flips that undo each other, then a write to the
       upper byte of ``CNT_SEU_REG``, which clears it
   * - ``sig_pass_times``
     - ``PED_CTRL`` set so that the stream reads the pedestals, a statistics
       run of K = 10 started first and still in progress at the end, then
       every channel hit once per column period at 8 bits with charges near
       full scale. ``tb_sig_figures`` times every register pass (exactly 40
       bunch clocks), every table pass with the port idle (at most 1,200
       core cycles) and under the load, and every double upset of a
       register or shadow bit in every run to ``REG_CRC_ERR`` (at most 120
       bunch clocks) and ``SHADOW_ERR`` (at most 3) (``+pass_figures``
       prints the pass figures)
