Chain readout model
===================

The token chain of the train build is model-checked in ``dv/murphi/gr_chain.m``
before and alongside ``gr_dchain``. Three chips share the bunch clock and the
data line, and ``o_end_readout`` of each chip drives ``i_start_readout`` of
the next. A DAQ starts a train, starts its conversion and raises
start-readout for the first chip at any point of that sequence, then waits
for end-readout of the last chip. Once every chip has read out its map, the
DAQ may run a second train. Because the chips run on one clock, one rule of
the model is one bunch edge of the whole chain. Its parameters are the free
choices of that edge: a soft-reset request for one chip, the pace of the
handshakes, a step of one chip's core, and the DAQ's next step.

Each chip has the train phases of ``gr_fcmd``, the map in the uplink FIFO,
the token input, the record logic of ``gr_dchain`` and its own soft-reset
handshake with the phases of ``gr_sreset_hs`` (hold, drain, quiesce, clear,
done). The FIFO holds the next map behind the words of a cut map that the
chip still drops, one word per bunch edge up to the word with ``eof``. The
next map's end of train waits in ``gr_fcmd`` until that drop has ended.

Running the model
-----------------

``make model`` runs it with the other models. It passes when the checker
prints ``No error found.``, and every ``cover`` must be reached.

.. list-table:: Result
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - gr_chain.m
     - 1,071,209
     - 4,944,188
     - 170 to 180 s on two threads

Model size
----------

.. list-table:: Parameters of gr_chain.m
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Chips on the line
     - 3
     - any
   * - Word length
     - 3 bunch clocks (end of event 2)
     - 16 (end of event 32)
   * - Map words after the header and end of event
     - 0, 1 or 2
     - 16 BCID words and 1,152 data words at most
   * - Hold limit
     - one bunch clock short of a record with two map words
     - ``HOLD_LIMIT``
   * - Handshake phases that wait for the other domain
     - 1 or 2 bunch clocks each
     - a few bunch clocks
   * - Soft resets per run
     - 1, of either domain, for any chip, at any edge of the first train
     - any
   * - Trains per run
     - 2
     - any
   * - Readouts per run
     - 2
     - one per train
   * - Words of a cut map ahead of the next map
     - 4 at most
     - 16 at most (the uplink FIFO)

A map may reach the FIFO read side one bunch clock after the end of its
conversion. The DAQ may give the first chip a second rise of start-readout
while that chip sends its record. Both readouts may fall in the first train,
or the second may fall anywhere in the second train. After the second
readout the run ends with ``i_rst_n``.

A two-word map of the first chip that the hold limit cuts may be a long map,
whose further words stay in the train map until the chip has dropped enough
of the FIFO. While they do, every word dropped is replaced, so the drop
lasts any number of bunch edges. Once the chain is read out, the last of
them enters the FIFO with ``eof`` at any edge. Four words of the cut map are
then ahead, and the next map can follow behind them. A long map sends the
same record as a two-word map, so the model chooses it at the edge that cuts
the record.

The core of the design ends a cut map with one word that carries ``eof`` a
few bunch clocks after the drop starts, so the drop ends during the readout
unless a soft-reset handshake holds it. A cut two-word map, whose rest is
already in the FIFO, gives that case in the model. The long map gives the
drops that end only after the readout, which the design reaches through a
held drop alone, and it is kept because it only widens the search.

Properties
----------

.. list-table:: Checks in gr_chain.m
   :header-rows: 1

   * - Property
     - Check
   * - At most one chip drives the line
     - Invariant, and an assertion at every edge.
   * - The token is never duplicated
     - Invariant. At most one chip holds or keeps the token or sees its rise.
   * - The token is never lost
     - Invariant. While start-readout is up and the chain is not read out,
       exactly one chip holds the token.
   * - Every chip sends one record per token, in chain order
     - Assertions at the start of each record and at each end-readout.
   * - The DAQ sees end-readout within a bound
     - A chip keeps a token at most one handshake (6 bunch clocks in the
       model) for each soft reset requested meanwhile, then holds it at most ``HOLD_LIMIT`` bunch
       clocks (assertions), and passes it at once. End-readout of the last
       chip therefore follows the token within three times that sum.
   * - A map token sends the whole map
     - Assertion at the end of the first header cycle: a map record has taken
       its header unless a soft reset has closed it. A map word missing when
       the line needs it, and a FIFO word out of place, are errors too.
   * - A word the reader does not expect is an error
     - Reading an empty FIFO, a map record started with no map in the FIFO,
       a map record cut while a cut map is still dropped and a new map
       written over an unread one all stop the run.
   * - The record is closed correctly
     - A no-map record never carries the truncated bit, and every record ends
       within the hold limit.
   * - The chip drops only while words of its cut map remain
     - Invariant. Outside the clear of a soft reset, the chip drops exactly
       while words of the cut map are in the FIFO or the train map.

The covers show that the search reaches a token before acquisition, during
acquisition, during conversion, after a lost map and after readout, a map
sent at the next token after a no-map record, a complete map record, an
empty train, a record cut by the hold limit, a record closed by a soft reset,
a no-map record with the soft-reset bit, a token kept through a bunch soft
reset, dropping ended by the clear, a header read after the token cycle, a
second token while the first is held, an end of train kept during a drop and
taken once the drop has ended, an end of train behind a FIFO full of a cut map,
and a token while a cut map is dropped ahead of the next map.

Decisions
---------

The model takes the following rules, which the specification (Chain readout)
and ``gr_dchain`` follow.

* The chip takes a token only while no soft-reset handshake is in progress
  and not in the bunch clock of ``sreset_done``. ``gr_fcmd`` updates
  ``map_valid`` and ``map_lost`` at the edge that samples ``sreset_done``, so
  the next bunch clock already shows a lost map.
* The token input (the samples of ``i_start_readout`` and a kept token) is
  reset by ``i_rst_n`` only, not by a bunch soft reset. A token that arrives
  during a handshake is kept and taken after it.
* ``o_idle`` is high only when no record is in progress. A kept token does not
  make the chip busy, so a bunch soft reset never waits for it.
* ``token`` to ``gr_fcmd`` is the bunch clock in which the chip takes the
  token, so ``gr_fcmd`` and ``gr_dchain`` see the same ``map_valid``.
* ``i_hold`` closes the record at once, for a soft reset of either domain.
  A core soft reset raises the hold and stops the FIFO read side in the same
  bunch clock, so the chip reads nothing from the FIFO after it sees the hold.
* A map word is sent only if the word, the end-of-event word, the released
  cycle and the end-readout pulse all fit in the hold limit.
* After a closed map record the chip drops the rest of the map up to
  ``eof``, one word per bunch clock, and ``i_cut`` ends the dropping. The
  chip reads the next map only once no word of the cut map is ahead of it.
* ``gr_fcmd`` keeps an end of train that comes while ``o_dropping`` is high
  and ends CONVERSION in the first bunch clock without a drop. The map
  becomes valid only then, when its header is the next word in the FIFO.

Counterexamples
---------------

Each case was seen with the rule in brackets taken out of a copy of the
model. Each is also a run of ``dv/units/dchain`` or a note for the chain test
of the top.

Case 1: token in the bunch clock of sreset_done (take tokens during the done pulse)
    A soft reset of the core ends while the chip keeps a token and its map
    was valid. The chip takes the token in the bunch clock of
    ``sreset_done``, still sees ``map_valid`` and starts a map record, but
    the clear has emptied the FIFO ("map record with no map in the FIFO").
    Run ``reset_token`` gives the token with the reset and expects a no-map
    record with the soft-reset bit and no FIFO read.

Case 2: token input reset by the bunch soft reset (token input on the soft reset)
    The token arrives while chip 1 is in a bunch soft reset. The reset
    clears the pending token, and no chip holds it ("the token is never
    lost"). Run ``reset_token`` checks that the record comes after the
    handshake.

Case 3: token taken during the handshake (take tokens until the unit is reset)
    A bunch soft reset passes its drain phase with the chip idle, then the
    token arrives and the chip starts a record. The reset hits the record
    and the token is gone ("the token is never lost").

Case 4: back-to-back soft resets
    With two soft resets requested one after the other, a kept token waits
    for both handshakes ("token pending too long" with a bound of one
    handshake). The bound is now one handshake per soft reset requested. At
    the register interface the requests are an I2C write apart, which is
    hundreds of bunch clocks.

Case 5: token during conversion (a finding, kept as specified)
    A chip whose conversion ends after the token has passed sends a no-map
    record and keeps its map. It ignores the next rise of start-acquisition,
    because it is still in CONVERTED, and sends the old map at the next
    token with the old train number. The DAQ must therefore wait for
    ``o_chip_sat`` of every chip to fall.

Case 6: map valid during a drop (end CONVERSION at the end of train while the chip drops)
    The hold limit cuts the long map of chip 0 after its first map word, and
    the chip drops the rest. Chips 1 and 2 send their records and the DAQ
    starts the second train. The eof of the cut map enters the FIFO in the
    bunch clock in which the DAQ raises start-readout, and one bunch clock
    later the conversion of chip 0 ends with an empty map behind the three
    words of the cut map still in the FIFO. The chip takes the token at the
    next edge, and two words of the cut map are still ahead of the header
    when its column count goes out ("map record without its header"). This
    is the record with column count 0 and the truncated bit that the train
    build sent, after which the chip drops the new map. The shortest trace
    has 37 bunch edges. Run ``drop_map`` of ``dv/units/dchain``, run
    ``train_drop`` of ``dv/units/fcmd`` and run ``drop_token`` of
    ``dv/units/train_top`` check the mended order.

Checking the checks
-------------------

.. list-table::
   :header-rows: 1

   * - Change to a copy of gr_chain.m
     - Result
   * - Take tokens in the bunch clock of ``sreset_done``
     - Map record with no map in the FIFO (case 1)
   * - Reset the kept token with the bunch soft reset
     - The token is never lost fails (case 2)
   * - Take tokens during a handshake until the unit is reset
     - The token is never lost fails (case 3)
   * - Keep dropping after ``i_cut``
     - The chip drops only while words of its cut map remain fails, because
       the clear has emptied the FIFO
   * - End CONVERSION at the end of train during a drop
     - Map record without its header (case 6)
   * - Check the hold limit one bunch clock short
     - End-readout after the hold limit

What the model leaves out
-------------------------

* Bits inside a word. A word is a few cycles, and the deadline for the header
  is the end of the first header cycle.
* The contents of the record, which ``dv/units/dchain`` compares bit by bit
  with a model of the record, fault flags included, together with the
  truncated and lost-map count pulses of each record.
* The Gray pointers and synchronizers of the FIFO, which
  ``gr_xdom_clear.m`` covers. The FIFO read side here stops and clears with
  the handshake phases.
* Acquisition and conversion details, the saturation and fault flags and the
  counters.
* Soft resets in the second train, so a clear never meets a map queued
  behind a cut one. The clear of a drop alone is reached in the first train.
* Long maps on chips 1 and 2, and the eof of a long cut map entering the
  FIFO while the chain is still read out. A chip behind the first gets its
  token only after the records of the chips before it, each at least 48
  bunch clocks long, while at most 16 words of a cut map wait ahead of a
  converted map. A drop that ends during the readout is reached with
  two-word maps, whose rest is one word.
* A second train before every chip has read out its map, which ``gr_fcmd``
  answers as in case 5.
* A map whose end of train was kept and that misses the second readout is
  not sent within the run.
