Protocol models
===============

Three Murphi models check the message protocol between the packet-side units,
the reorder pipeline and the reassembly table before and beside the RTL. All
are explored exhaustively by rumur. ``make -C model`` builds and runs them,
and ``make -C model counterexamples`` runs five deliberately broken variants
that must fail, which shows that the checks can fire. Each counterexample we hit
while writing the models is listed at the end with the unit test that now
covers it.

Message model
-------------

``model/bby_messages.m`` follows one stream from the MAC ports to the free
list. A message ends on a port and takes a cell, the window classes it by
time from its arrival time, sends an on-time one to reorder and takes the
class from the verdict, reorder anchors and stores it, playout decides the
positions in order once their gate has passed, and unpack or playout hands
the chain back. The stream can be disabled at any point, after which playout
waits for the window to drain, flushes with stopping decides until it gets
``DECIDE_NONE`` and lets unpack drop its queue.

Every unit holds a message in its own variables, so a message that a unit
does not expect (a verdict without an insert, a decision without a request,
a release away from the cursor) is an error at the step that receives it.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Design
   * - Sequence modulus
     - 8
     - 256
   * - Window slots, anchor offset
     - 4, 1 behind
     - 64, 27 behind
   * - Messages
     - 5 with one sample each, sequence numbers 6, 7, 0, 1, 2, and one misplaced
     - any
   * - Copies
     - Message 0 twice (one per port), the others once
     - any
   * - Cells
     - 3, one per message
     - 8,192, up to 24 per message
   * - Time
     - 0 to 7 in units, early limit 2, late limit 1, G = 2
     - radio cycles
   * - Zero run limit
     - 2 positions
     - 1,024 samples

Message 4 has sequence number 2, which shares its slot with message 0, so a
late copy of message 0 can meet its reused slot. An arrival may come one unit
before its early bound or after its late bound, which gives every class.

Checks:

* Each cell is free or held by exactly one unit, and every hand-over comes
  from the unit that holds it.
* Every accepted arrival gets exactly one class.
* A stream is anchored exactly while it holds a message, and every stored
  message lies in the window at its own slot.
* An on-time message reaches reorder before its position has been decided.
* While the stream runs, no stored message is behind the cursor, no on-time
  message is discarded and every zero run lies behind the gate.
* Once the stream has stopped, or has played the whole frame, and everything
  is quiet, every cell is free.
* No state is stuck (``--deadlock-detection stuck``). A final state counts as
  done when time has run out and the stream is stopped or has played the
  frame.

Giving message 2 a second copy as well raises the state count from 4.3 to
12.7 million and the processor time to about 7 minutes, which is too long for
two cores, so only message 0 has a copy.

Pipeline model
--------------

``model/bby_pipeline.m`` is a cycle model of ``bby_reorder`` and of the cell
manager's free lists. One rule is one clock of the whole block, and its
parameters are the inputs of that cycle: a message ending on either port for
either stream with any sequence number, and a decide or stopping decide from
playout for either stream. The window merges the ports one descriptor per
cycle. Reorder admits one operation per cycle, never for a stream that is
locked, and alternates between inserts and decides when both could go. Stage
1 reads the stream's head, anchored flag and map, stage 2 commits an insert
or makes the decide's RAM read, and stage 4 commits the decide with the body
read two cycles earlier. The stream is unlocked in its commit cycle.

The cell manager keeps two free lists with a head, a tail, a count and a
prefetched link of the head. A pop from a list of one cell does not need the
link. A pop from a longer list takes the prefetched link and reads the next
one, which lands a cycle later. A returned chain is spliced onto a list with
one link write to the old tail, or becomes head and tail of an empty list.
Pops and splices happen in the same cycle, and the model starts with every
cell on list 0 and list 1 empty at its reset values.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Design
   * - Streams
     - 2
     - 8
   * - Sequence modulus, slots, anchor offset
     - 4, 2, 0 behind
     - 256, 64, 27 behind
   * - Arrivals
     - Stream 0 with any sequence number, stream 1 with 0 or 1
     - any
   * - Cells, free lists
     - 2, 2
     - 8,192, 2
   * - Pipeline
     - admission, 4 stages
     - admission, 6 stages
   * - Link read latency
     - 1 cycle
     - 2 cycles

Checks:

* Each cell is on a free list or held exactly once, walking the lists through
  their links, and each list's count equals the cells it holds.
* A prefetched next always equals the stored link of the head.
* At most one operation of a stream is in the pipeline.
* An insert never overwrites a stored message, and a decide only frees the
  slot that still holds the message it read, which is the first one from the
  current head.
* A decide that finds nothing finds a stream that holds nothing.
* A stream is anchored exactly while it holds a message.
* An insert or a decide that waits more than 12 cycles is an error, which
  stands in for deadlock because the clock rule is always enabled.

Reassembly model
----------------

``model/bby_reassembly.m`` is the reassembly table at the smallest size at
which requests collide. Fragments of either stream and sequence number arrive
on either port at any time, and one read-modify-write stage takes one
operation at a time: a fragment, an unfragmented message, a timeout, a stop,
the completion of an entry or the return of one chain. Each rule is one such
operation, so two requests that meet in one cycle are two rules in either
order. Join writes are requests that the cell manager takes in some later
step, in any order, and so is the chain waiting in the one-deep return
channel.

A fragment is added to its entry as in the specification, and a join is asked
for as soon as both neighbours of a pair are held, so fragments arriving in
any order owe at most two joins at completion. A complete entry leaves once
its joins have landed. A dropped entry returns its chains one per step,
lowest subsequence first, once none of its joins is pending, and its place is
free after the last one. Every entry in progress of a stream is dropped in the
step in which the newest sequence number moves past it, and all of them in
the step in which the table sees the stream's stop.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Model
     - Design
   * - Streams, ports
     - 2, 2
     - 8, 2
   * - Sequence numbers
     - 0 and 1 on stream 0, 0 on stream 1, counted modulo 4
     - 0 to 255
   * - Stale distance
     - 1 to 2 behind
     - 64 to 128 behind
   * - Fragments per message
     - 3, the last with E
     - up to 32
   * - Entries
     - 2
     - 16
   * - Return channel
     - 1 chain
     - one return port of the cell manager

Checks:

* No two entries in progress or complete hold the same stream and sequence
  number. The lookup itself also fails if it finds two.
* A join lands only on two fragments that the table still holds in the same
  entry, and no pair is joined twice.
* No chain is returned while a join of it is pending, and no entry is freed
  with a join pending.
* A complete entry leaves with no join pending and with exactly one landed
  join per fragment boundary.
* No entry in progress lies stale behind the newest sequence number of its
  stream, and a stopped stream has no entry and no newest number.
* A complete entry holds every subsequence up to its last and passed the
  length check, an entry in the table holds at least one chain and a free one
  holds nothing.
* No state is stuck (``--deadlock-detection stuck``).

Because a chain is named by its place in the table, every chain leaves the
table exactly once by construction, either in the message or through the
return channel.

The model leaves out cell numbers and free lists, byte counts, time, the
counter events, the REASSEMBLY bit, the packet reset and the descriptor
channel to the window, which takes a completed message in the step it leaves.
Unfragmented messages only move the newest sequence number. The length check
and the second E are switched off by ``MALFORMED: false``, because the drop
they cause falls in the same step as a completion and they nearly triple the
run time.

Two choices of the design are simpler in the model. The design gives each
place two blocks of records, so a place takes a new message while it still
frees a dropped one, where the model frees the place first. And the design
takes a complete entry out of the table at once and lets its descriptor wait
for the joins outside, where the model keeps the entry until they land, so a
late copy of one of its fragments is a duplicate in the model and starts a
new entry in the design. Neither changes who owns a chain, which is what the
model checks.

Results
-------

The models were run on 8 threads of a machine shared with other jobs, so
the processor time is the better guide. Two free cores need about half of it.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Wall time
     - Processor time
     - Result
   * - ``bby_messages.m``
     - 4,255,228
     - 12,383,670
     - 20 to 54 s
     - about 2 min
     - No error
   * - ``bby_pipeline.m``
     - 2,400,297
     - 23,543,625
     - 158 to 194 s
     - about 6 min
     - No error
   * - ``bby_reassembly.m``
     - 3,556,210
     - 33,398,945
     - 101 to 122 s
     - about 3.5 min
     - No error
   * - ``bby_reassembly.m`` with ``MALFORMED: true``
     - 9,442,030
     - 93,982,215
     - 319 s on 3 threads
     - about 10 min
     - No error

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Variant
     - Error found
     - Design rule
     - Directed test
   * - Message model with G = 1
     - An on-time message reaches reorder after its position was decided
     - G must exceed the path from the last beat to the slot plus the skew
       of the time view, so that the gate opens strictly after the insert
     - The gate belongs to playout. ``class_boundaries`` in ``bby_window``
       checks that a lead equal to the late limit is on time
   * - Pipeline without the lock
     - Either an insert overwrites a stored message (two copies of one
       number, one cycle apart, both read the map before either writes it) or
       a stopping decide that found nothing commits after an insert of its
       stream has landed. Which one is reported first depends on the search
       order
     - A stream with an operation in flight is not admitted again
     - ``copies_two_cycles_apart``, ``stop_right_after_insert`` and
       ``decide_meets_its_stream_again`` in ``bby_reorder``,
       ``copies_on_both_ports`` in ``bby_window``
   * - Pipeline without the link bypass
     - A list of one cell takes a splice and reads the head's link in the
       same cycle, before the splice has written it
     - A splice onto a list of one cell sets the prefetched next to the
       spliced head directly
     - Cell manager tests (the free lists are not part of these units)
   * - Reassembly table without ``JOIN_WAIT``
     - A dropped entry returns a chain whose join to its neighbour is still
       on its way to the link RAM, which would write the link of a free cell
     - A dropped entry returns nothing until every join it asked for has
       landed
     - ``test_eviction_after_join`` in ``test_reassembly_load``
   * - Reassembly table without ``DESC_WAIT``
     - A complete entry leaves with a join pending, so unpack could follow a
       stale link
     - A message leaves the table only after its joins have landed
     - ``test_interleaved_completion`` in ``test_reassembly_load``
   * - Pipeline with a wait limit of 6 cycles
     - A decide waits 7 cycles behind a decide and an insert of its own
       stream
     - None, the limit in the model was too tight. Playout must allow for a
       decide that waits this long
     - ``decide_meets_its_stream_again``

Decisions
---------

These are the choices we made where the specification or the contracts left
room. The ones marked *interface* should be stated in the interface
specification.

* A stream's window is anchored exactly while it holds a message. An insert
  anchors only when it is stored, and the decide that frees the last message
  unanchors the stream (*interface*, it follows from the sequence window rules
  but is not said that way).
* A decide that finds no message answers ``empty`` = 1, also for
  ``DECIDE_ZERO`` and ``DECIDE_NONE``. ``body`` is zero unless the outcome is
  ``DECIDE_RELEASE`` or ``DECIDE_DISCARD`` (*interface*).
* A stopping decide discards in sequence order from the head, one message per
  decide, and moves the head past each one.
* The window takes ``stream_active_i`` in its last stage before the class is
  fixed, not when the descriptor arrives, so an arrival on a stream that was
  disabled on any earlier cycle is classed disabled.
* The window returns chains and emits class events for insert responses ahead
  of time-classed descriptors, and class events of one stream need not come in
  arrival order (*interface*, counters only see totals).
* An early limit equal to the lead is on time and a late limit equal to the
  lead is on time, as the strict comparisons in Arrival classes say.
* The model takes time in whole units and lets a descriptor be on its way for
  less than one unit. G = 2 units therefore stands for "more than the path".
* Messages are one sample each in the message model, so overlapping messages
  and discards while running never arise there. The pipeline model leaves out
  positions altogether and releases the first message whenever one is stored,
  because outcome selection is not a protocol question.
* The pipeline model leaves out the window's time classes, the descriptor
  bodies and the unpack queue. Returned chains are spliced the cycle after
  they are returned, window returns onto list 0 and playout returns onto
  list 1.
* List 1 starts empty with head and tail at their reset value 0, which is
  also a cell on list 0. A list that a pop empties keeps no head or tail in
  the model. Either way the first splice onto an empty list must set head and
  tail and write no link, or it would link the chain into a live list.

For the reassembly model:

* An evicted entry's place is still being freed, so the fragment that
  evicted it waits on its port and is taken again from the lookup once a place
  is free. While an evicted place is being freed, a fragment of another new
  message waits too instead of evicting a second entry. A fragment of the same
  new message on the other port waits and then joins the entry the first one
  created, so one message never takes two entries (*interface*, the
  specification says the new entry takes the evicted one's place but not
  when, and the wait counts against the parser's queues).
* A fragment of an entry that is complete but still waiting for its joins is
  dropped alone as a duplicate, even above the last subsequence. Such an entry
  is never evicted, timed out, dropped as stale or by a stop, since it has
  left the table as far as the rules go (*interface*).
* The table drops a stopping stream's entries in progress in the cycle it sees
  the stop, and the stop finishes once no entry, waiting fragment or
  descriptor of the stream is left. A complete entry of the stream still
  leaves as a message, which the window classes disabled.
* A timeout is an operation on any entry in progress at any time. The stage
  checks the entry as it stands when the timeout passes it, so a timeout
  never hits an entry that completed or a place that was reused in between.
* Join writes land in any order. The cell manager takes them in order, which
  is one of the cases.
* Chains are named by their entry and subsequence rather than by cell. With
  five cell numbers, even under symmetry reduction, the search did not finish
  in five minutes. A liveness property that the table can always drain was
  dropped for the same reason, so only stuck states are found.
* Stream 1 uses one sequence number, which is enough to fill the table
  against stream 0 and to stop one stream while the other holds an entry.
  An earlier revision of the model with two sequence numbers on both streams
  (without the landed-join count) found no error in 8,453,562 states and
  441 s on 4 threads, which is too long for ``make -C model``.
