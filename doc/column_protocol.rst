Column ownership model
======================

The column ownership protocol between gr_colmgr, gr_l1m, gr_xdom and the core is model-checked in two Murphi models under dv/murphi/. Both are checked exhaustively with rumur.

``gr_columns.m`` models capture, commit, match, release, streaming, conversion, return and the soft reset handshake. Each domain's logic is a set of rules, and the checker tries every interleaving of the two domains. The crossings in this model are in-order queues, and "both sides of every crossing are cleared together" is a single step.

``gr_xdom_clear.m`` models how that clear is done with Gray pointers. It has one FIFO in each direction, the four pointers, their synchronized copies and the request and acknowledge levels. It has no columns or events.

Running the models
------------------

``make model`` generates each checker with rumur, compiles it with ``-O2
-mcx16`` and runs it, with a limit of five minutes per model. A model passes when the checker prints ``No error found.`` and exits with status 0. An uncovered ``cover`` counts as an error, so a run that no longer reaches a listed case fails.

.. list-table:: Results
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - gr_columns.m
     - 4,546,496
     - 15,406,464
     - 100 to 120 s on 8 threads, 235 s on one
   * - gr_xdom_clear.m
     - 2,752
     - 8,241
     - below 1 s

The liveness proof after the search takes about 40 s of this and runs on one thread.

Model size
----------

.. list-table:: Parameters of gr_columns.m
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Columns (active depth)
     - 3
     - 32 (16 in the train build)
   * - Accept queue entries
     - 2
     - 16
   * - Accepts in flight
     - 3
     - unbounded
   * - Latency L
     - 1 and 2
     - programmable
   * - Window W
     - 0 and 1 (up to two columns per event)
     - 0 to 3
   * - Timestamp
     - modulo 4
     - modulo 512
   * - Event number
     - modulo 4
     - counter width
   * - Bunch-to-core FIFO
     - 2 entries
     - per gr_xdom
   * - Return FIFO
     - 2 entries
     - per gr_xdom

Every start state picks one latency and one window, and the search covers all four pairs. With L = 2 and W = 1, a column can wait until L + W = 3 bunches after its own, so the modulo-4 timestamp is the tightest that works.

An accept is in flight from its arrival until its event leaves the core or is dropped by a soft reset. The model uses three because with two a two-entry queue never overflows.

Properties
----------

.. list-table:: Checks in gr_columns.m
   :header-rows: 1

   * - Property
     - Check
   * - Every column is in exactly one state and one place
     - Invariant. The holder of each column number is found in the open and waiting registers, the pending list, the queue entries, the bunch-to-core FIFO, the core and the return FIFO. A column that is not free must be held exactly once, by the place that matches its state. A free column is held nowhere.
   * - No column is lost
     - Same invariant, and the liveness property below.
   * - At most two columns are speculative
     - Invariant.
   * - Events leave in accept order with consecutive numbers
     - Assertion when the core finishes an event. Events dropped by a soft reset leave a gap in the numbers, and the dropped events must be the oldest in flight.
   * - Every accept in flight is held exactly once
     - Invariant. Queue entries, overflow counts, EVENT entries in the FIFO and the event in the core add up to the accepts in flight.
   * - Matching is exact
     - Assertions at every accept. Each column matched must still be unclaimed, and no committed, unclaimed column inside the window may be left. A column therefore goes to the earliest accept that covers it.
   * - Release at TS + L + W + 1
     - Invariant. The pending list is in TS order, holds no column older than L + W, and holds exactly the committed bunches that no accept took.
   * - A word the receiver does not expect is an error
     - A COLUMN entry outside an event, an EVENT entry inside one, a conversion of a column not handed to the core and a return of a column that is not returning all stop the run.
   * - The handshake is four-phase
     - Invariant. Request and acknowledge are low whenever no soft reset is in progress.
   * - No deadlock
     - Liveness. From every reachable state, a state can be reached in which no accept is in flight, no handshake is in progress and every column is free, open or waiting. Accepts that find no column and overflow records must therefore leave the core too.

``gr_xdom_clear.m`` checks that no entry is read that was not written since the last clear (a phantom entry), that no unread entry is overwritten, that entries are read in write order and that the handshake always completes.

Every case in the list below is reached in gr_columns.m and is a ``cover`` in the model: an accept with no column, an accept with a full window, three columns pending, a blind bunch, an overflow record behind a full queue, an overflow that releases columns, overflow records at the queue head, a soft reset during a conversion, with a return in flight, with a full bunch-to-core FIFO and in the middle of a queue entry, and a bunch reset with queued events.

Decisions
---------

The following points are not fixed by the protocol description. The model takes them as stated, and the RTL must do the same.

* The fast-command stream is delayed by the capture depth, so an accept arriving in bunch A is matched at the edge that decides the column of bunch A. On one bunch edge, the waiting column is decided first, the open column then becomes the waiting one, the accept is matched, the columns that no later accept can match are released, and a free column is opened last. A column released on that edge can be opened on the same edge.
* A returned column is freed on its own edge. The model lets it land before or after the bunch edge, so the first-free choice is checked both ways.
* An accept that finds the queue full adds one to the overflow count of the last entry. When the stream writer has sent that entry's columns, it sends one empty EVENT entry per overflow, numbered after the entry.
* A soft reset is requested only while no handshake is in progress.
* When the core sees the request, it aborts the column it converts and drops its event. The event counts as lost. EVENT entries still in the bunch-to-core FIFO are lost at the clear.
* If the stream writer has sent the EVENT entry of the head queue entry but not all its columns, the clear drops that entry. Its remaining columns are freed and its event counts as lost. Its overflow records stay queued, because they are separate, later events. This is the fix for case 1 below.
* A bunch soft reset loses every event in flight. The event counter continues, and no accept is taken while the bunch units are held in reset.
* When the bunch side raises the request, it stops reading the return FIFO as well as writing the bunch-to-core FIFO. The columns still in the return FIFO are freed by the clear with the others handed to the core. This is the fix for case 2.
* The crossing clear is done in this order:

  #. The core clears its own pointers (bunch-to-core read, return write) on the edge that raises the acknowledge.
  #. The bunch side clears its own pointers (bunch-to-core write, return read) on the edge that sees the acknowledge and drops the request.
  #. The core drops the acknowledge and resumes only when the request is low and its synchronized copies of both bunch pointers read zero. This is the fix for case 3. ``gr_xdom`` meets it by order rather than by a check: the bunch side clears its pointers one bunch cycle before it drops the request, so the cleared pointers reach the core's synchronizers no later than the request level.
  #. The bunch side resumes when it sees the acknowledge low. The core cleared before it raised the acknowledge, so the bunch side's copies are already current.

  The synchronizer flops are not reset. Their copies follow the cleared pointers.
* gr_xdom_clear.m assumes that values launched by one domain on different edges reach the other domain in launch order. Values launched on one edge can arrive in either order, and a clear that changes several Gray bits can be seen once as any mix of old and new bits. The 2-flop synchronizers of one destination domain give this when their latencies differ by at most one cycle.

The model passes with columns opened during a handshake. It also passes, when the clear is one step, with the stream writer running during a handshake. Both rules are kept as decided. gr_xdom_clear.m shows that the stream writer must stop, because a write after the core's clear overwrites an unread entry.

What the models leave out
-------------------------

* Timing. The ratio of the clocks, the synchronizer latency and the conversion time appear only as the order of rules.
* The data-lost flag of a blind bunch, the lost-event counter, the placement of the reset flag, header contents and gr_uplink.
* CONFIG entries, the reserved queue slot and setting changes at a boundary, with the releases and flags they cause.
* The noise veto as a separate input. A bunch is committed or erased by one free choice, which covers a hit, no hit and a veto.
* Windows of more than one bunch (three or four columns per event), the four-entry head compare, more than three columns, changes of the active depth and the train build.
* Derandomizer back-pressure, apart from the freedom of the core to stall.
* The mailbox crossing and its clear.
* In gr_columns.m, the Gray pointers. gr_xdom_clear.m covers them, with one two-entry FIFO each way and without columns.

Counterexamples
---------------

Each case is written as a test for the RTL. "Seen" is what the model showed for the protocol as first written.

Case 1: core soft reset inside a queue entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus
   Continuous build. Give a hit in bunch n, and an accept whose window holds bunch n. Request a core soft reset so that it reaches gr_l1m after the EVENT entry of this event is in the bunch-to-core FIFO and before its COLUMN entry is written. The stream writer writes at most one entry per bunch clock, so with hits in two bunches of a window of 1 the request has two bunch clocks to land in. Sweep the request over every bunch clock from the accept to the last COLUMN entry.
Expected
   No COLUMN entry reaches gr_wilk outside an event. Every column returns to the free list exactly once. The event is counted lost, the next frame skips its number, and the first frame after the lost events carries the reset flag.
Seen
   After the handshake the stream writer resumed the half-sent entry and wrote its COLUMN entry with no EVENT entry before it ("COLUMN entry outside an event"). The event had already been counted lost with the FIFO, so its column would be converted into no event or into the next one.
Fix
   The clear drops a partly sent head entry (see Decisions).

Case 2: the bunch side reads the return FIFO during a handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus
   The core returns one column and the bunch side frees it, so the return FIFO pointers are 1 on both sides. Request a soft reset of either domain. The core clears its write pointer to 0 when it acknowledges.
Expected
   The bunch side reads no return entry between the request and its own clear. Every column is freed exactly once.
Seen
   The bunch side kept reading. Its copy of the write pointer read 0, against a read pointer of 1, so the FIFO looked non-empty and slot 1 was read. That slot holds a stale column number, and that column was freed a second time ("read of a phantom entry" in gr_xdom_clear.m). The protocol said only that the bunch side stops writing the crossings.
Fix
   The bunch side stops reading and writing both crossings when it raises the request.

Case 3: the core resumes before the cleared pointers reach it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stimulus
   The bunch side writes two entries, so its bunch-to-core write pointer is 2 (Gray 11), and the core's copy of it reads 2. Request a soft reset. The core clears its read pointer to 0 and acknowledges. The bunch side clears its write pointer to 0 (Gray 00) on the edge that drops the request. Let the request reach the core one core cycle before the write pointer.
Expected
   The core reads nothing after it resumes until the bunch side writes again.
Seen
   The core resumed on the low request while its copy of the write pointer still read 2, so it read two phantom entries from stale storage. Because two Gray bits change, the copy can also pass through 1 or 3.
Fix
   The core resumes only when its copies of the bunch pointers read zero.

gr_xdom_clear.m also fails if the core clears its pointers when it leaves the handshake instead of when it acknowledges, or if the bunch side writes after the core's clear. Both failures are reads of phantom entries or overwrites of unread entries.

Checking the checks
-------------------

Each change below was made to a copy of gr_columns.m to confirm that the model catches it.

.. list-table::
   :header-rows: 1

   * - Change
     - Result
   * - Keep a partly sent entry at the clear
     - COLUMN entry outside an event (case 1)
   * - Do not free the columns handed to the core at the clear
     - Column in no place
   * - Release a column one bunch early
     - Pending list differs from the unclaimed bunches
   * - Match only from age L + 1
     - Committed column in the window left unmatched
   * - Number an overflow record after sending it
     - Event leaves the core out of order
   * - Open columns during a handshake
     - Passes
   * - Run the stream writer during a handshake
     - Passes (fails in gr_xdom_clear.m)
   * - Read the return FIFO during a handshake
     - Passes (case 2 in gr_xdom_clear.m)

The runs cover DR-04 (overflow records kept in order), DR-06 (no column freed or reopened while the core holds it) and DR-07 (no phantom return entry after a soft reset).
