Protocol models
===============

Two Murphi models check the message protocol between the packet-side units
and the reorder pipeline before and beside the RTL. Both are explored
exhaustively by rumur. ``make -C model`` builds and runs them, and
``make -C model counterexamples`` runs three deliberately broken variants that
must fail, which shows that the checks can fire. Each counterexample we hit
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

Results
-------

Both models were run on 8 threads of a machine shared with other jobs, so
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
