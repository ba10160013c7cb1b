Train build
===========

The train testbench ``tb_train_top`` puts four ``gr_train_top`` on one chain,
as on a readout board. A DAQ model (``tb_daq``) drives start-acquisition and
start-conversion into every chip and the token into the first chip. Each
chip's ``o_end_readout`` is the next chip's ``i_start_readout``, and the DAQ
samples the shared line with each chip's ``o_dout_oe``, watches every
``o_chip_sat`` and waits for end-readout of the last chip. Each chip has its
own chip ID (0x31 to 0x34, so I2C addresses 0x51 to 0x54), discriminators,
analog memory and comparators. The four chips share one I2C bus, on which SDA
is low while the master or any chip pulls it down. The master is the
``tb_i2c_master`` of the continuous testbench with ``BIT_NS`` set to 10,000,
which gives 100 kHz.

The Python model ``dv/model/gr_train_model.py`` reads the same stimulus file
and writes the records each chip must send. The testbench decodes every
record from the line, bit by bit, and compares it word by word. Both are built
from ``doc/interface.rst`` alone.

Running the model
-----------------

To generate the train cases and check each against its intent, run from the
repository root:

.. code-block:: sh

   python3 dv/model/gen_train_cases.py --out dv/tests/cases --model-out build/model

The generator fails a case whose outcome would depend on timing the model
cannot know, such as a soft reset close to a token. To run the model on one
file:

.. code-block:: sh

   python3 dv/model/gr_train_model.py --stim dv/tests/cases/train_smoke.stim --out build/model/train_smoke

The model's own tests run with ``python3 -m unittest discover dv/model``.

Stimulus file
-------------

The file follows the format of the continuous stimulus, with a bunch of
200 ns. Bunch numbers count stimulus
bunches. A ``wait`` line holds the count until the chips reach the stated
point, so the file does not depend on conversion and readout times. Nothing
else happens on the inputs during a wait. Per-chip lines name the chip
(0 to 3) in their first field.

.. list-table:: Train keywords
   :header-rows: 1
   :widths: 10 26 64

   * - Keyword
     - Fields
     - Meaning
   * - ``build``
     - ``%s``
     - ``train``. Bunch 0 only.
   * - ``chips``
     - ``%d``
     - number of chips on the chain (4).
   * - ``chipid``
     - ``%d %h``
     - chip, value of its ``i_chip_id`` pins.
   * - ``acq``
     - ``%d``
     - ``i_start_acq`` level, stable at the edge that starts the bunch.
   * - ``conv``
     - ``%d``
     - ``i_start_conv_n`` level, set like ``acq``.
   * - ``token``
     - (none)
     - the DAQ raises the token into the first chip for four bunch clocks.
   * - ``wait``
     - ``conv``, ``readout`` or ``token %d``
     - hold the stimulus until every ``o_chip_sat`` is low, until the last
       chip pulses end-readout, or until the given chip drives the line.
   * - ``fcmd``
     - ``%h``
     - code on ``i_fcmd`` of every chip.
   * - ``disc``
     - ``%d %d %f %f``
     - chip, channel, start offset and width in ns.
   * - ``gain``
     - ``%d %h``
     - chip, 36-bit ``i_gain`` from 1 ns after the edge, held.
   * - ``veto``
     - ``%d``
     - chip: ``i_noise_veto`` high across the falling edge in this bunch.
   * - ``amdef``, ``amem``
     - ``%d %d %f %f %f %f``
     - chip, then as in the continuous build.
   * - ``amdualdef``, ``amdual``
     - ``%d %d %f %f %f %f %f %f``
     - chip, then as in the continuous build (both charge samples).
   * - ``wr``
     - ``%d %h %d %h %d``
     - chip, register address, byte count, value and span of an I2C write.
   * - ``rd``
     - ``%d %h %d %d``
     - chip, register address, byte count and span of a checked I2C read.
   * - ``end``
     - ``%d``
     - the last line, with the drain in bunches.

The master sends a START in the bunch of its line, and a bit takes 10 µs
(50 bunches). The STOP of a write of ``n`` bytes comes ``50 (9 (n + 2) + 1)``
bunches after its START, and the next START at least 26 bunches after that.
The generators give a write a span of ``50 (9 (n + 2) + 4)`` bunches and a
read ``50 (9 (n + 3) + 6)``. The model applies a write at the end of its
span, except a ``SOFT_RESET`` write, which it applies at the STOP. A rise of
start-acquisition inside any transaction, a read included, loads the shadows
after the STOP, and the generator fails a case whose rise falls within four
bunches of a transaction's START or STOP unless the shadows would load the
same values either way.
Discriminator pulses start 20 ns after the edge and are 40 ns wide.

Model outputs
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - File
     - Content
   * - ``records.txt``
     - every record in line order: a line ``record chip words cut_low
       cut_high R header end_of_event``, then one 16-bit map word per line
       (BCID words, then 36 time and 36 charge words per column)
   * - ``columns_<chip>.txt``
     - ``train capture_bunch R mode`` for every converted column of the chip,
       with the gain mode of its CONFIG entry (0 EXTERNAL to 3 LOW)
   * - ``reads.txt``
     - ``chip bunch address bytes value mask`` per ``rd`` line, with mask
       bits clear where the model does not know the value
   * - ``pins.txt``
     - ``chip pin bunch level``: the level (0, 1 or ``x`` for unknown) that
       the output holds from two bunch clocks after the stimulus bunch on
   * - ``check.txt``
     - ``records``, ``readouts``, ``end`` and ``drain``
   * - ``summary.txt``
     - each record with its token bunch and a note, the expected counters,
       and every note about the stimulus

Comparing records
~~~~~~~~~~~~~~~~~

A record is the bits a chip sends while its ``o_dout_oe`` is high. It must
hold a 16-bit header, whole 16-bit words and a 32-bit end-of-event word.
Records are compared in line order:

* the chip, the header and the end-of-event word must be equal to the model's,
  bit by bit, and a failure names each end-of-event field that differs;
* the number of map words must lie between ``cut_low`` and ``cut_high``,
  which equal the full count unless the hold limit or a soft reset cuts the
  record;
* BCID words must be equal, and in every data word the hit and gain bits must
  be equal and the code within ``2^(12 - R)`` of the model's.

The comparator model takes ``R`` from ``o_ramp_range`` at each ramp start and
checks it against ``columns_<chip>.txt``.

The model sets the conversion fault bit when any enabled channel of any
column of the train has a charge or time run that times out (the stored
value reaches full scale) or is stuck (the stored value is below 0), and the
stale-pedestal bit when any enabled channel is processed with subtraction or
suppression on for its gain and its entry's ``res_tag`` is neither 7 nor
``R - 8``. A masked channel sets neither. The generator fails a case with a
stored value between ``2^R - 2`` and ``2^R + 2`` LSB, because whether that
comparator fires before the run ends is not specified.

Register reads
~~~~~~~~~~~~~~

A read returns each byte as it stood when the chip fetched it, not at the
end of the transaction. The chip fetches the first byte at the SCL edge that ends the
read address byte, 1,412 bunches after the START, and each further byte
about one byte time (450 bunches) later. A multi-byte field comes from the
latch taken with its first byte. The model evaluates each byte in a window of
24 bunches on either side of its fetch, and the generator fails a case whose
byte changes inside that window or whose read spans a ``wait`` line.

The model knows a value only where the specification fixes it:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Known value
   * - ``FREE_COLUMNS``
     - ``DEPTH`` in force in IDLE, CONVERTED, READOUT and DONE; ``DEPTH``
       less the committed and the two open columns in ACQUISITION; ``DEPTH``
       less the committed columns in CONVERSION until the first column can
       have been returned
   * - ``AQ_LEVEL``
     - 0 outside CONVERSION, except in the bunches after a rise of
       ``i_start_acq`` and during a soft-reset handshake; 0 in CONVERSION
       before the conversion starts; 1 while the last COLUMN entry of a
       train of 10 or more columns must still wait (see below)
   * - ``TRAIN_PHASE``
     - the model's phase, and CONVERSION until the shortest conversion the
       stored values allow has passed
   * - ``CNT_CONV_TIMEOUT``, ``CNT_CONV_STUCK``, ``CNT_PED_STALE``
     - the columns of the converted trains with a timeout, a stuck
       comparator or a stale pedestal, counted once per column; unknown
       while a train with such a column converts, and after a soft reset
       aborted such a conversion until the counter is cleared
   * - ``CNT_TRUNCATED``, ``CNT_SRESET_LOST``
     - the records with the truncated bit, and the no-map records with the
       soft-reset bit, counted when their chip releases the line
   * - ``IND_DATA``
     - the value last written, or what an indirect read of the statistics
       target loaded: the channel enable mask, whose bits 63:36 read 0
       whatever was written, or for the unfilled buckets bits 63:36 alone,
       at 0; unknown after an indirect read of another target

The last COLUMN entry of a train of ``n`` columns enters the crossing no
earlier than the end of the time run of column ``n - 9``, because the core
holds one COLUMN entry beyond the eight-entry crossing. The model takes the
shortest time of each column from its stored values, with both runs lasting
until the latest enabled comparator fires, and knows that ``AQ_LEVEL`` reads
1 from 24 bunches after the conversion start to 24 bunches before that bound.

Output levels
~~~~~~~~~~~~~

The model gives the level of each power enable, ``o_chip_sat`` and
``o_busy`` after every edge that the "Train outputs" table names, and the
testbench compares it in every bunch clock from two bunch clocks after that
edge. While the stimulus waits, its bunch count holds, so an output that
changes during a wait is unknown until the wait has ended. The model also
leaves a level unknown where the specification does not fix it, such as
``o_chip_sat`` during conversion. After a record cut by the hold limit, the
rest of its map is dropped at one word per bunch clock from the edge after
the release of the line. The model lets the drop end once the 16 words of
the full uplink FIFO are dropped (fewer when fewer words are left beyond the
two that the reader holds ahead), and at the latest 24 bunch clocks after
the release. A record that ends while the stimulus waits for the readout is
taken as released in the last three bunch clocks of the wait when it is the
last one on the chain, and as dropped during the wait otherwise. Because the
next conversion ends only after the drop, ``o_chip_sat`` and ``o_pwr_adc``
of the next train stay unknown until four bunch clocks after the latest end
of the drop. A train counts as converted during a drop only when the
earliest end of the drop comes after the latest end of its own conversion.
``o_busy`` rises for the first acquired
bunch with a valid hit, which includes BCID 0 and 1 and a vetoed bunch but
not the two bunches after acquisition whose columns are still opened.

Checks in the testbench
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - one driver
     - at most one ``o_dout_oe`` is high in every bunch clock, and the line
       is never unknown while driven
   * - end-readout
     - ``o_end_readout`` is high only after the chip has released the line
   * - link power
     - ``o_pwr_link`` is high while the chip drives the line
   * - token passed
     - every ``wait readout`` ends with end-readout of the last chip within
       ``+wait_limit`` bunch clocks (100,000 by default)
   * - conversion time
     - core cycles from the fall of ``i_start_conv_n`` to the fall of each
       chip's ``o_chip_sat``, printed, and failed above ``+conv_limit``
   * - readout time
     - bunch clocks from the edge that takes each chip's token to the edge
       that drives its end-readout, printed, failed above ``+readout_limit``,
       and equal to the record's length plus two
   * - conversion end
     - ``o_chip_sat`` and ``o_pwr_adc`` fall within one bunch clock of each
       other
   * - outputs
     - ``o_pwr_analog``, ``o_pwr_adc``, ``o_pwr_link``, ``o_chip_sat`` and
       ``o_busy`` of every chip hold the level of ``pins.txt`` at every
       bunch clock

Model assumptions
~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes the one below, and
the cases avoid the situations in which it matters.

* A train's number is the train counter at its accepted fall of
  ``i_start_conv_n``, after which the counter (``EVENT_COUNT``) counts up.
* A no-map record carries the number of the last train that started a
  conversion, or 0 if none has since ``i_rst_n`` or an ECR.
* The hit count counts channels, once per channel with the hit bit set, not
  time and charge words separately.
* A soft reset reaches a chip that sends its map between the STOP of the
  write and the end of the handshake (20 bunches later), so the record holds
  the map words started before some bunch of that window.
* The handshake pins are first sampled at the edge that starts bunch 2,
  once the reset synchronizer has passed ``i_rst_n``.
* A blind bunch with a valid hit counts in ``CNT_DROPPED_HITS`` when every
  column within ``DEPTH`` is committed at the edge that decides it.
* The core serves an indirect access to the statistics target at once, so
  the cases read ``IND_DATA`` a whole I2C transaction after the command.

Runs
----

Every run uses four chips and a fixed seed. Most runs take trains of 200 to
300 bunches at the default 12 bits, with one to four columns per chip, so the
readout stays short. Every run checks the end-of-event word of every record,
including its conversion fault and stale-pedestal bits.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Run
     - What it covers
   * - ``smoke``
     - two trains with random hits, empty maps, train number read back; hits
       in BCID 1 and 2 and in the three bunches from the fall of
       start-acquisition
   * - ``saturation``
     - depth 4 in two chips: saturation mid-train, blind and dropped hits,
       a veto in the same bunch as a new hit, counters read back
   * - ``cmp_faults``
     - comparators that never fire and comparators stuck high, on charge and
       time, in several columns of one chip beside a clean column, and a
       masked channel whose comparator would never fire; a 10-bit pedestal
       entry used at 12 bits by suppression alone (on a suppressed channel),
       an 8-bit entry of a gain that is not processed, and a 12-bit entry
       used at 10 bits by subtraction alone in a second train; both record
       bits and ``CNT_CONV_TIMEOUT``, ``CNT_CONV_STUCK`` and ``CNT_PED_STALE``
       of every chip read back after each train, one chip's counters cleared
       between them
   * - ``resolution``
     - 12 bits, then 8 bits in every chip, then 10 bits in one chip
   * - ``suppression``
     - thresholds per gain written through the indirect window, suppression
       of both gains and subtraction of the low gain in one chip
   * - ``hold_limit``
     - a hold limit of 2,000 bunch clocks cuts a three-column record after
       121 map words and keeps its conversion fault bit, ``CNT_TRUNCATED``
       read back
   * - ``wrong_phase``
     - every wrong-phase handshake edge and a token while the first chip
       holds it, ``CNT_WRONG_PHASE`` read back
   * - ``no_map``
     - a token before any train, a token after the maps were read out, and a
       token that passes every chip while its conversion waits for
       ``ADC_SETTLE``, after which the next token reads the maps
   * - ``drop_token``
     - maps of eight columns cut by the hold limit after 30 map words in
       chip 0 and after the header in chip 3, a second token as soon as the
       chain is free, which passes chips 0 to 2 while chip 3 still drops the
       rest of its map, then a train of three columns per chip that converts
       within its bound and is read out whole
   * - ``drop_map``
     - Four maps of chip 3, the last chip of the chain, are cut after 78 of
       365, 44 of 876, 18 of 511 and 10 of 292 map words at 8 bits. Three
       bunch clocks after the end-readout of chip 3 a train starts whose
       acquisition lasts three bunch clocks at ``FE_SETTLE`` 2. It has no
       filled column in chip 3, with ``ADC_SETTLE`` 0, 1, 2 and 0. Chips 0
       to 2 have one column in the first and the last of these trains. Chip
       3 converts each train while it still drops the rest of its cut map,
       and a token three bunch clocks after the fall of every
       ``o_chip_sat`` must read the new map of every chip. Every conversion
       is checked against 11,000 core cycles, which the cut trains of 12
       columns stay below and a drop of the whole rest of a cut map would
       exceed.
   * - ``sreset_bunch``
     - a bunch soft reset of chip 2 while chip 0 holds the token, and of
       chip 1 while it holds the token; the next train carries the soft-reset
       bit, ``CNT_TRUNCATED`` counts the closed record, which keeps its
       conversion fault bit, ``CNT_CONV_TIMEOUT`` counts its columns, and
       ``CNT_SRESET_LOST`` counts chip 2's no-map record and not chip 1's
       closed one
   * - ``sreset_core``
     - the same with core soft resets
   * - ``first_access``
     - start-acquisition, a discriminator pulse and an I2C START in the first
       bunch clock after ``i_rst_n``; ``o_busy`` raised by a hit in BCID 0 and
       by a vetoed hit, and not by a hit captured after acquisition
   * - ``sreset_acq``
     - a bunch soft reset in IDLE followed by the rise of start-acquisition
       in the first bunch after it, a bunch soft reset during acquisition
       (its columns lost) and a core soft reset during acquisition (its
       columns kept), each followed by a hit in the first bunch after it and
       by the next I2C START as early as the bus allows
   * - ``sreset_conv``
     - a core soft reset during conversion and a bunch soft reset while the
       conversion waits for ``ADC_SETTLE``: ``STATUS.TRAIN_PHASE`` still
       high, no-map records with the soft-reset bit for two tokens, counted
       in ``CNT_SRESET_LOST``, and the bit on the next train; a comparator of
       the waiting chip that never fires is counted only in that next train
   * - ``sreset_settle``
     - core soft resets while the conversion waits for ``ADC_SETTLE``, one
       in mid-wait and one just after the fall of start-conversion, and a
       reset of both domains: no-map records with the soft-reset bit,
       ``FREE_COLUMNS`` 16, and a next train that holds only its own
       columns
   * - ``status``
     - ``FREE_COLUMNS``, ``AQ_LEVEL`` and ``TRAIN_PHASE`` read in IDLE, in a
       3,000-bunch ACQUISITION with three columns committed in a chip of
       depth 8, in CONVERSION while ``ADC_SETTLE`` runs, in CONVERTED, in
       READOUT while the first chip sends eight columns, and in DONE, where
       the new depth is in force; then a full memory at 12 bits read during
       its conversion, with ``FREE_COLUMNS`` 0 and ``AQ_LEVEL`` 1
   * - ``reset_traffic``
     - ``i_rst_n`` pulled in the first train of ``smoke``; every column must
       be erased, the line released, and the whole case replayed
   * - ``random_start``
     - ``smoke`` with the chips started from a random register state
   * - ``long``
     - a 1 ms train of 5,000 bunches with columns on both sides of the
       BCID wrap, whose BCID words must carry wrap counts 0 and 1
   * - ``sreset_flag_bunch``
     - bunch soft resets of chip 0 in IDLE, of chip 2 in DONE, of chip 1
       once and chip 3 twice in CONVERTED: the soft-reset bit on the next
       train of each, on no train of the others, on the no-map records of
       chips 1 and 3 for two tokens, and ``CNT_SRESET_LOST`` of every chip
       (2 for chips 1 and 3, 0 for the others)
   * - ``sreset_flag_core``
     - the same with core soft resets
   * - ``stats_mask``
     - statistics channel masks written with every bit set, with bits 63:36
       alone and with a pattern, read back through the indirect window with
       bits 63:36 at 0, ``IND_DATA`` read as written before the read
       command, bits 63:36 of the unfilled buckets at 0, and a mask kept
       through a train
   * - ``aq_level``
     - 16 columns near full scale at 12 bits in chip 0, ``AQ_LEVEL`` fetched
       about 600 bunches into the conversion, while the seventh column
       converts, reads 1
   * - ``drop_random``
     - seven rounds in which chip 3 (and chip 0 in some) sends a record cut
       by a random hold limit, with random column counts and
       ``ADC_SETTLE``, and then takes a train of zero to two columns as
       soon as the DAQ allows, whose token comes 0 to 10 bunch clocks after
       every ``o_chip_sat`` has fallen. The trains without a filled column
       (two rounds) convert while chip 3 still drops the rest of its cut
       map. In one round a token passes chip 3 while its conversion waits
       for a long ``ADC_SETTLE``. In another, a core soft reset reaches
       chip 3 while it sends the end-of-event word of its cut record, which
       leaves nothing to drop. The STOP of a bunch soft reset of chip 3
       comes just after the end of a readout, so the reset can reach it
       before its drop has ended. Only the last chip of the chain still
       drops when the next train starts.
   * - ``drop_full``
     - Full memories at 12 bits near full scale are converted as soon as
       the DAQ allows after maps cut by the hold limit, while the rest of
       each cut map is dropped, and every conversion is checked against
       139,000 core cycles. First every chip sends 16 columns cut after at
       most 15 map words by hold limits of 50 to 300 bunch clocks, and
       chip 3 reads its full memory out whole. Then chips 2 and 3 send 15
       and 10 columns cut after a few map words, and last chip 3 alone
       sends 16 columns of one hit every other bunch, cut after nine map
       words by a hold limit of 195. Each of these full memories takes a
       hit in almost every bunch from the bunch clock after the last
       end-readout, and must be read out whole.
   * - ``drop_cut``
     - Maps of 1, 5, 10 and 16 columns in chip 3 are cut by the hold limit
       after the header, inside the BCID words, in the first, a middle and
       the last column, one word short of the map, and not at all, with the
       limit at either end of the range that sends those words. Chip 0 cuts
       its map of one column in some rounds. Each cut record is followed,
       from the bunch clock after the chain's end-readout, by a train of 0 to
       3 columns at 8 bits, or at the end by a full memory at 12 bits that
       is checked against 139,000 core cycles and read with a hold limit of
       exactly its length. The token of every map comes a few bunch clocks
       after every ``o_chip_sat`` has fallen, and each new map must be read
       out whole. Every chip runs at ``ADC_SETTLE`` 0, and start-conversion
       of a train without a filled column falls 9 bunch clocks after chip 3
       releases the line, so its ``o_chip_sat`` falls when the dropping
       ends. The run's wait limit of 19 fails it unless ``o_chip_sat`` falls
       within about 31 bunch clocks of the release. That allows 24 for the
       dropping, 4 for the end of CONVERSION after it, 2 for the output and
       1 for the sampling of the wait.

The run ``full`` fills all 16 columns of every chip at 12 bits, with every
stored value near full scale (4,093.2 LSB) so that every run lasts as long as
a run can, and reads the four maps out. It runs in CI, and ``make
train-full`` runs it beside ``gain_full``. It fails when a chip takes more than 139,000 core
cycles from the fall of ``i_start_conv_n`` to the fall of its
``o_chip_sat``, or more than 20,000 bunch clocks (4 ms) from its token to its
end-readout, and prints both figures. The measured figures are in the
README.

The corner cases of the requirements are counted at the train top by cover
points. The coverage section of ``doc/verification.rst`` lists them with the
runs that reach them.

Scope and limits
----------------

The model covers the train phases and their wrong-phase edges, capture with
speculation, saturation, blind and dropped hits, the noise veto, the map with
suppression and subtraction per gain, masked channels, the chain record with
its fault flags, the hold limit, no-map records, the power enables,
saturation and busy, the column fault counters, the status registers, and
soft resets of either domain in every phase, including while another chip or the
same chip holds the token. It does not cover:

* a soft reset in the few bunches in which the train event starts streaming;
* a token that arrives during a soft-reset handshake;
* ``CTRL.PWR_FORCE``, the statistics run in the dual modes and its aborts,
  bits 35:0 of the unfilled buckets and the core counters of the indirect
  window;
* ``CNT_FRAMES``, and ``AQ_LEVEL`` and ``FREE_COLUMNS`` while the columns of a
  train are streamed and returned.

A drop ends at most 24 bunch clocks after the release of the line, and every
chip before the last one on the chain is followed by at least one record of
51 bunch clocks. Only the last chip can therefore still drop when the next
train starts, and no token reaches a chip while it drops. The top-level runs
reach a conversion held by a drop and a chain passed while the last chip
drops. A token in DONE or a token kept through a soft reset while the chip
drops is reached only by the unit runs ``dchain/drop_no_map``,
``dchain/drop_reset`` and ``dchain/drop_short_no_map``, and the rise of the
drop in every state of the map reader only by ``evb/drop_train``. No cover
point of ``dv/cover_points.txt`` counts drops.

Automatic gain selection
------------------------

The train model applies the gain rule of ``doc/interface.rst`` (Automatic
gain selection) to every converted channel, with the ``MODE`` and ``SWITCH``
that ``GAIN_CTRL`` holds at the train's phase boundary. In EXTERNAL it
converts the sample that the channel's gain bit chose. In AUTO, HIGH and LOW
it converts both samples and picks the gain by the mode, as the continuous
model does. The charge word carries the picked gain and its code, and every
time and charge word of the record carries the mode in bits 15:14, the words
of masked and suppressed channels included. The conversion fault bit takes
the picked gain's timeout and a stuck comparator of either gain.
``CNT_GAIN_LOW`` counts the channels that AUTO picked low, and the model
leaves it unknown while such a train converts, as it does the column fault
counters. The gain runs do not start a statistics run.

Stimulus and checks
~~~~~~~~~~~~~~~~~~~

Two keywords give a cell both charge samples. An ``amem`` or ``amdef`` line
gives both gains the same sample.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Keyword
     - Fields
     - Meaning
   * - ``amdual``
     - ``%d %d %f %f %f %f %f %f``
     - chip, channel, high-gain sample and delay, low-gain sample and
       delay, time and delay, for the capture of that bunch only
   * - ``amdualdef``
     - the same
     - the channel's default from that bunch on

The analog memory and comparator models are those of the continuous
testbench. In a dual charge run ``i_cmp`` fires from the high-gain sample and
``i_cmp_low`` from the low-gain one, and a sample of 4,096 LSB or more never
fires. While ``o_rd_dual`` is 0 the comparator model drives random levels on
``i_cmp_low``. The model writes the mode as a fourth field of
``columns_<chip>.txt``, and the comparator model checks ``o_rd_dual`` at each
ramp start against it. The testbench also checks that ``o_rd_dual`` changes
only at the rise of ``o_ramp_reset``. The DAQ compares bits 15:12 of every
data word exactly, so the mode, hit and gain bits must match the model.

The generator draws the charge of each hit in high-gain LSB above the
pedestal, from a front end per chip with a pedestal per channel and gain and
a gain ratio per channel. The header of the stimulus file lists them. The
high-gain sample is the high-gain pedestal plus the charge, and the low-gain
sample is the low-gain pedestal plus the charge divided by the ratio. Every
sample is written 0.3 LSB above its code with a delay of 0.2, so the model's
code is exact and the pick is exact for a code at ``SWITCH`` as well. A sample
that must never fire is written at 4,200 LSB or more, and no sample lies
between 4,000 and 4,200 LSB, so that no timeout is left undecided.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Run
     - What it covers
   * - ``gain_full``
     - every chip in AUTO fills its 16 columns at 12 bits, charges of both
       gains with a high-gain overflow in every column, so that every charge
       run lasts to full count, and every time near full scale; checked
       against 139,000 core cycles and 20,000 bunch clocks like ``full``;
       ``CNT_CONV_TIMEOUT`` and ``CNT_CONV_STUCK`` read 0 and
       ``CNT_GAIN_LOW`` counts the low picks
   * - ``gain_saturation``
     - ``saturation`` in AUTO: depth 4 in two chips, blind and dropped hits of
       both gains and a veto in the bunch of a new hit, beside a chip in
       EXTERNAL
   * - ``gain_chain``
     - the chain in AUTO with a different ``SWITCH`` per chip, high-gain codes
       one below, at and one above ``SWITCH``, an overflow of both gains, a
       stuck low-gain comparator on a channel picked high, a high-gain
       pedestal subtracted, and bits 3:2 of ``GAIN_CTRL`` read as 0; then two
       trains with random modes per chip, every mode in the first of them;
       in the second, one chip in AUTO at 10 bits with ``SWITCH`` off the
       10-bit step, and one in AUTO with ``SWITCH`` 0, which picks every
       channel low and counts one low pick in each drain cycle
   * - ``gain_sreset``
     - in a train in AUTO, a bunch soft reset and a core soft reset during
       acquisition and a core soft reset during conversion, each in its own
       chip and followed by an access in the first bunch after it; the next
       train is converted in AUTO, and ``GAIN_CTRL`` reads back unchanged

``make train-full`` runs ``full`` and ``gain_full`` with the seeds of their
runs in ``tests.txt`` and prints a line for each with the longest
conversion and readout of the four chips and their limits. It fails when
either figure is missing or over its limit. Give ``TRAIN_FULL_CASES`` to run
one of them alone.

Cover points
~~~~~~~~~~~~

``tb_cover_train`` takes the mode of each train from the CONFIG settings
loaded at its phase boundary.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Cover point
     - Counted when
     - Reached by
   * - ``gain_external_columns``, ``gain_auto_columns``,
       ``gain_high_columns``, ``gain_low_columns``
     - a charge run starts for a column of a train in that mode
     - ``gain_chain``, and AUTO in every gain run
   * - ``gain_high_timeout_low``
     - a channel leaves ``gr_wilk`` in AUTO with the low gain picked and a
       full-scale high-gain code
     - every gain run
   * - ``gain_saturation_auto``
     - the column manager raises saturation while a train in AUTO acquires
     - ``gain_saturation``
   * - ``gain_mode_next_train``
     - a charge run starts in another mode than the charge run before it
     - ``gain_chain``
   * - ``gain_below_switch_10``, ``gain_below_switch_12``
     - AUTO picks the high gain for a high-gain code one LSB or less below
       ``SWITCH`` at that resolution, taken from the CONFIG entry ahead of
       the channel
     - ``gain_chain``
   * - ``gain_at_switch_10``, ``gain_at_switch_12``
     - AUTO picks the low gain for a high-gain code at ``SWITCH`` or less than
       one LSB above it
     - ``gain_chain``
   * - ``gain_both_timeout``
     - AUTO picks the low gain with both comparators timed out
     - ``gain_chain``
   * - ``gain_stuck_low``
     - a low-gain comparator is high when a dual ramp starts
     - ``gain_chain``

The train runs convert in AUTO at 10 and 12 bits only, so the picks next to
``SWITCH`` at 8, 9 and 11 bits are counted in the train build only by the
unit run ``wilk/gain_switch_train``. No train run has a stuck high-gain
comparator in a dual mode, or runs statistics in AUTO. The unit runs
``wilk/gain_flags_train``, ``ped/gain_stats_train`` and
``ped/gain_mode_abort_train`` cover those cases in the train build. As for
the resolution, the mode of a train is loaded at the rise of
start-acquisition, when no event is in flight, so a mode change in flight
and the abort of a statistics run by it belong to the continuous build, and
``gain_mode_next_train`` checks instead that the next train converts in its
new mode.

Readback signatures and upset counters
--------------------------------------

The train model predicts the registers of this feature with the signature
timeline of ``dv/model/gr_sig_model.py``, which the continuous model uses as
well. Each chip has its own timeline. The train model feeds it the I2C
transactions with the times of the testbench's master at 100 kHz, the phase
boundaries, every write into the pedestal table, the core soft resets, and
the upsets, flips and deposits of the stimulus. The register image follows
the stored registers of the train build, with ``TP_CTRL`` and ``FINE_CTRL``
as 0 and bits 63:36 of ``CH_MASK`` as written, and the table image holds the 72
entries that the model predicts, the results of a statistics run included.
The timeline runs twice, with every time that the specification leaves open
at its earliest and at its latest, and a byte is compared only where both
runs agree.

The statistics run is modelled in EXTERNAL. Each drained channel of an
enabled bucket adds its charge code while the bucket has fewer than ``2^K``
samples, and the full buckets are finalized into the table when the last
one fills. The timeline takes the new table at a time between the start of
the conversion and its end.

Stimulus
~~~~~~~~

An upset, a flip or a deposit acts at the stated offset into its bunch (100
ns in every case, the falling bunch edge), far from the edge at which the
copies are repaired.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Keyword
     - Fields
     - Meaning
   * - ``upset``
     - ``%d %s %d %d %f``
     - chip, target, bit, copies (a mask of the three copies) and offset in
       ns. The target is a register of the triplicated file (``CTRL`` to
       ``IND_DATA``, ``CRC_CTRL``, ``REG_CRC_REF``, ``TAB_CRC_REF`` and
       ``GAIN_CTRL``) or ``BX_SHADOW``, ``CORE_SHADOW`` or ``CTRL_APPLIED``
   * - ``pedflip``
     - ``%d %d %d %f``
     - chip, table index, bit and offset: the bit of the entry is inverted in
       the table RAM
   * - ``walkflip``
     - ``%d %d %f``
     - chip, bit and offset: the bit of the register walker's CRC state is
       inverted
   * - ``msgflip``
     - ``%d %d``
     - chip and bit: the signature bit of the next message that the table
       crossing takes is inverted while the crossing holds it
   * - ``setcount``
     - ``%d %s %d``
     - chip, counter of this feature and value, deposited at the falling
       edge of the bunch

The testbench writes the flipped value into the flop itself (``copy_r`` of
each ``gr_cell_tmr``, the walker's ``state_r``, the crossing's
``tab_data_r``, a counter's ``value_r`` or the word of the table RAM), which
holds it until the next edge of its clock writes it again. Two upsets at one
time are applied one after the other, 2 ps apart. The flops are not forced,
because a force on them slowed every run of the Verilator build about
tenfold. A double upset changes the voted
value, and the model follows it only for bits that the train build does not
use: ``UPLINK_GAP``, ``BC0_OFFSET`` and ``LATENCY`` in the register file and
``LATENCY`` in the bunch shadows (bits 167:160 of ``bx_cfg_t``). The
generator fails a case with any other double upset.

Expected values
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Known value
   * - the five counters, ``CRC_CTRL``, ``CRC_STATUS``, the references
     - the value of both timeline runs at the fetch; an upset counts in its
       own bunch, a register fault by the third register pass (120 bunch
       clocks) after the change, a table fault by the third table pass of
       620 core cycles and the crossing, ``SHADOW_ERR`` within three bunch
       clocks
   * - ``REG_CRC``, ``TAB_CRC``
     - the CRC-32 of the image as it stands, once both runs have completed a
       pass of it; unknown while a flipped pass or result is the last one
   * - ``REG_CRC_PASSES``
     - a range: the counts of both runs at the fetch, widened by two passes
       on each side and by two more for each write that held the walker,
       modulo 256, and only before the first ``wait`` line, because the
       stimulus holds its count for a time that the model does not know
   * - ``TAB_CRC_PASSES``
     - not compared, because the two runs differ by more than 255 results at
       the first fetch that a read can reach (1,412 bunches after its START)

The model writes the ranges to ``ranges.txt``, one line per pass count read:
chip, bunch of the read's START, register address, low and span. The
testbench checks each against the byte it read, modulo 256, and fails a run
in which a range was not checked.

Runs
~~~~

Every run uses the stored values of ``smoke``. A reference is written from
the generator's own copy of the registers (or from the table that the model
predicts after a statistics run), and each case is failed by the generator
when a value it intends is not the model's or is not known.

The chip fetches the first byte of a read at the SCL fall that ends the
eighth bit of the read address byte, 1,362 bunches after the START and one
bit before the time that the read windows above take. A read that must see
an upset or a flip therefore starts so that the chip fetches a stated delay
after the event, and the event also lies before the model's window.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Run
     - What it covers
   * - ``sig_upsets``
     - during a train, eight single upsets of random bits and copies of the
       register file and ``GAIN_CTRL`` in chip 0, and four of the shadows in
       chip 1 (the top and bottom bit of the 119-bit CONFIG snapshot of the
       train build, a bunch shadow bit and ``CTRL_APPLIED``); in chip 2, two
       register upsets and a shadow upset in one bunch clock (one count in
       each counter), and register upsets in two consecutive bunch clocks;
       every record equal to the model, ``CNT_SEU_REG`` and
       ``CNT_SEU_SHADOW`` of every chip read back, ``CRC_STATUS`` 0
   * - ``sig_double``
     - ``REG_CHECK`` on in chip 0 and a double upset of ``UPLINK_GAP`` bit 3:
       ``REG_CRC_ERR`` fetched 154 bunch clocks after the upset; a double
       upset of the bunch shadow's ``LATENCY`` in chip 1: ``SHADOW_ERR``
       fetched 40 bunch clocks after it; the counters of both chips, the
       changed ``UPLINK_GAP``, and ``SHADOW_ERR`` cleared after the next
       boundary stays clear
   * - ``sig_flips``
     - both checks on in chips 0 and 2, four flips of the register walker's
       CRC state and four of a table result in the crossing in each: no
       fault, no count, and ``REG_CRC`` and ``TAB_CRC`` equal to their
       references
   * - ``sig_table``
     - ``TAB_CHECK`` on in chip 1 and a random bit of a random table entry
       flipped: ``TAB_CRC_ERR`` fetched 64 bunch clocks after the flip,
       ``TAB_CRC`` of the changed table, the bit flipped back and
       ``CNT_TAB_CRC_ERR`` 1
   * - ``sig_writes``
     - ``REG_CHECK`` on in chip 2, then ``CH_MASK`` with bits above 35 set
       (8 bytes, about 80
       register passes from its first data byte to its STOP), ``HOLD_LIMIT``
       and ``BC0_OFFSET`` written, and the new reference written last: no
       fault, ``REG_CRC`` of the new image, and a train with the new mask
   * - ``sig_poll``
     - six reads of ``REG_CRC_PASSES`` of chip 3, the first in the first
       bunch clock after ``i_rst_n`` and each following one 26 bunches after
       the previous STOP: each in its range
   * - ``sig_stats``
     - ``TAB_CHECK`` on in chip 0, a statistics run of the low gain of
       channels 0 to 5 with K 4 over one train of 16 columns (its record cut
       by a hold limit of 1,500), then the table reference of the model's
       new table: no fault, and ``TAB_CRC`` equal to it
   * - ``sig_train``
     - both checks on in chips 0 and 3 through a train of one to three
       columns per chip read out without ``wait`` lines: ``REG_CRC_PASSES``
       in its range before and during the readout, a walker flip in chip 0
       without a fault, and a table entry of chip 3 flipped during the
       readout, which gives ``TAB_CRC_ERR`` and one count
   * - ``sig_resets``
     - a read in the first bunch clock after ``i_rst_n``, both checks on in
       chip 1, a bunch soft reset and then a core soft reset, each followed by
       a read 26 bunches after its STOP: the pass count goes on, no fault,
       ``TAB_CRC`` unchanged, and the soft-reset bit on the next train
   * - ``sig_reset_traffic``
     - ``sig_resets`` with ``i_rst_n`` pulled at stimulus bunch 5,017, in a
       register pass, and the case replayed from bunch 0, 20 bunch clocks
       after the release
   * - ``sig_saturation``
     - the five counters of chip 0 set to 65,534, then three upsets of each
       group, a shadow bit upset twice in three changes of the difference,
       and a register bit and a table bit each changed, restored and changed
       again: all five read 65,535
   * - ``sig_pass_times``
     - chip 0 with a statistics run in progress through a full train of 16
       columns converted at 8 bits and read out, with double upsets of
       register bits at three points of a pass (``LATENCY`` just after its
       byte is read, the longest wait). ``tb_sig_figures``, bound into each
       chip, times every register pass (exactly 40 bunch clocks), every
       table pass idle (at most 620 core cycles) and under the load, and
       every double upset of every run to ``REG_CRC_ERR`` (at most 120
       bunch clocks) and ``SHADOW_ERR`` (at most 3). Chip 1's pass counts
       are read once early, while the model's range of ``TAB_CRC_PASSES``
       still fits its 8 bits

Limits
~~~~~~

* ``TAB_CRC_PASSES`` is compared only once, early in ``sig_pass_times``,
  and ``REG_CRC_PASSES`` only before the first ``wait`` line of a case.
* Double upsets are made only of bits that the train build does not use,
  and never of ``CTRL_APPLIED``, whose reload the specification does not
  give.
* After ``i_rst_n`` in mid-run the case is replayed 20 bunch clocks after the
  release, so the first access after that reset is not in its first bunch
  clock. The first bunch clock after the initial release is covered by
  ``sig_poll`` and ``sig_resets``.
