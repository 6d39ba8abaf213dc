Formal proofs
=============

We prove with SymbiYosys the properties that random simulation is most likely
to miss: that the free lists never lose or duplicate a cell, that the two
ports share their prefetch queues without taking a cell twice, that the sample
FIFO keeps order across its two clocks, that reorder runs one operation
per stream and answers each request once, that the 48-bit counters carry,
wrap and latch their high word correctly, and that the payload code corrects
every single flip and flags every double flip. Each unit has a harness in
``formal/`` that wraps it, taps its registers and states every property once
as a single expression. The proof reads the harness through the Yosys slang
frontend, which takes immediate assertions only, so the same harness also
holds the properties as concurrent SVA. Those run in the simulator under
random stimulus (``formal/sim/``), where the harness assumptions turn into
checks on the testbench that drives the unit.

Running
-------

``make -C formal formal`` runs every proof and every cover task and fails
unless each one ends in PASS. An undecided induction or an unreached cover is
a failure. ``make -C formal sim`` runs the
five cocotb tests through ``dv/run_test.py``. Results go to ``BUILD``
(``build/formal`` by default).

Each proof has a cover task beside it. The cover task shows that the events
the properties talk about can happen at all under the harness assumptions, so
a proof cannot pass because the assumptions ruled everything out.

Tracked elements
----------------

The free-list unit and reorder take their sizes from the package, so we prove
them at full size. Instead of a shadow of every cell or slot, the harness
follows one element that the solver picks freely: a cell (``tracked_cell_i``)
or a stream and slot. Because the choice is free, a property proved for that
one element holds for every element. For example, if some cell could be
handed out while it is still on a free list, the solver would pick that cell,
and the check that a cell enters a prefetch queue only from the first-use
range or from the head of the list being popped would fail for it.

For the free lists the harness keeps the tracked cell's place (first-use
range, prefetch queue, client, returned chain or free list) and its position
there, counting from the head. The link RAM is outside the unit. The harness
constrains only what matters to the tracked cell: a link read returns the
tracked cell exactly when the cell is next in line on that list, and any
other cell otherwise. The client returns only chains whose head and tail agree
with where the tracked cell is, and never more cells than it holds.

The harness works out on its own which queue slot each port is offered. A
port with cells in its own queue gets that queue's head. A port whose queue is
empty gets the second cell of the other queue while that queue holds two or
more, or its only cell while the other port does not ask for one. For example,
with levels of 0 and 3 and both ports asking, port 0 gets slot 1 of queue 1
and port 1 gets slot 0, and the tracked cell moves from slot 2 to slot 0. The
ready inputs are free in every cycle.

Results
-------

Every proof and cover task ended in PASS in ``make formal`` at this release.
The times are wall-clock times on an 8-core machine that other jobs shared,
so they vary with the load. ``make formal-sim`` passes every test of the five
harnesses.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Proof
     - Time
     - Cover depth
     - Time
   * - ``bby_cellmgr_free``: 8,192 cells, 6 return sources, prefetch depth 4, link latency 3
     - k-induction of depth 3 (bitwuzla), unbounded
     - 61 s
     - 20 cycles
     - 4 s
   * - ``bby_cdc_fifo``: 4 words, 3-stage synchronizers, both clocks free
     - abc pdr, unbounded
     - 143 s
     - 40 steps of either clock
     - 5 s
   * - ``bby_reorder``: 8 streams of 64 slots, descriptor RAM returning any data
     - k-induction of depth 10 (bitwuzla), unbounded
     - 36 s
     - 16 cycles
     - 9 s
   * - ``bby_csr_counters``: all 120 counters at 48 bits, one tracked
     - k-induction of depth 4 (bitwuzla), unbounded
     - 69 s
     - 16 cycles
     - 34 s
   * - ``bby_ecc_encode`` and ``bby_ecc_decode``: full 137-bit code word
     - k-induction of depth 5 (bitwuzla), unbounded, given the syndrome
       relation that abc pdr proves in the linear task (see Code words)
     - 15 s and 6 s
     - 6 cycles
     - 15 s

Free lists
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Label
     - Property
   * - ``p_count``
     - Free cells (both lists, first-use range, prefetch queues and the chain
       waiting for its splice) plus held cells equal 8,192, and the held count
       matches the cells the client holds
   * - ``p_fresh``
     - The tracked cell is in the first-use range exactly while the first-use
       counter has not reached it
   * - ``p_handout``
     - A cell enters a prefetch queue only from the first-use range or from
       the head of the list being popped, so no cell is handed out twice
   * - ``p_alloc``
     - A port offers the tracked cell exactly when the port is due an offer and
       the cell sits in the slot that the port is offered
   * - ``p_offer``
     - A port is offered a cell exactly when its own queue holds one, the other
       queue holds two or more, or the other queue holds one and the other
       port does not ask
   * - ``p_refuse``
     - A port that asks is refused only when fewer cells wait in both queues
       than ports ask in that cycle
   * - ``p_distinct``
     - Two ports that take in the same cycle never both get the tracked cell,
       so no cell goes to both ports (the simulation checks every cell)
   * - ``p_head``, ``p_tail``, ``p_position``
     - A list's head and tail registers name the tracked cell exactly when it
       is first or last on that list, so no cell sits on a list twice or on
       both lists
   * - ``p_meet``
     - After a pop of a one-cell list meets a splice onto the same list, the
       list holds exactly the spliced chain, with its head, tail and length
   * - ``p_first_splice``
     - The first splice after reset lands on an empty list and writes no link
   * - ``p_queue``, ``p_hold``, ``p_flight``, ``p_state``
     - Helper relations for the induction: queue contents, the waiting chain,
       one link read in flight per list, counter ranges

Sample FIFO
~~~~~~~~~~~

The writer numbers its words, and the reader expects the numbers back in
order whether it reads a word or flushes it.

.. list-table::
   :header-rows: 1

   * - Label
     - Property
   * - ``p_take``
     - A word leaves the FIFO exactly when the reader takes it, or while a
       flush runs
   * - ``p_order``
     - Every word that leaves (read or flushed) carries the next number, so
       words keep their order and none is lost or taken twice
   * - ``p_count``
     - Words written minus words taken equal the true occupancy
   * - ``p_occupancy``
     - The true occupancy never exceeds the depth (no overflow)
   * - ``p_free``
     - The free count never claims more room than there is, so a writer that
       keeps to it cannot overflow the FIFO
   * - ``p_underflow``
     - A word is taken only while the FIFO holds one
   * - ``p_progress``
     - A stored word is shown within 4 read cycles (synchronizer stages plus
       one) unless a flush is running

Reorder
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Label
     - Property
   * - ``p_one_open``, ``p_lock``
     - At most one operation per stream between admission and response, and
       the stream lock covers exactly that time
   * - ``p_insert_response``
     - Every admitted insert is answered once, 3 cycles later, with its
       stream and chain, and no other insert response appears
   * - ``p_decide_response``
     - Every admitted decide is answered once, 7 cycles later, with its
       stream, and no other decide response appears
   * - ``p_slot_insert``, ``p_slot_free``, ``p_slot_shadow``
     - A slot is written only while free and released at most once per
       insert, and the occupancy bit follows the shadow
   * - ``p_anchor``
     - A stream is anchored exactly while it stores a message

Counters
~~~~~~~~

The harness wraps ``bby_csr_counters`` and tracks one counter that the solver
picks. It can be any of the 13 counters of a stream, any of the 7 of a port,
or one of the two word counters (CORRECTED and UNCORRECTABLE). A plain 48-bit
reference adds that counter's events, decoded from the inputs in the harness,
one cycle late like the event register. It adds one per event, the run length
for a zero run, the sample count for ECC_ZEROED and the word count for a word
counter. The word and sample counts are free over their whole port width (0
to 7), which includes the 0 to 4 words and 1 to 4 samples the unit is given.
A word counter is selected by ``read_global_i`` and bit 0 of the index, so
the harness leaves the port and group bits of its select free.

The proof starts from any reachable state, so the reference can sit just
below 2^24 or 2^48 and both the carry into the upper half and the wrap of the
whole counter are covered without counting there. The register block holds a
counter's select from two cycles before a latch on, and the harness assumes
the same.

.. list-table::
   :header-rows: 1

   * - Label
     - Property
   * - ``p_value``
     - The tracked counter's upper half plus its pending carry, over its lower
       half, equals the reference in every cycle
   * - ``p_read``
     - A read of the tracked counter returns the reference of two cycles
       earlier in its low word
   * - ``p_pair``
     - The low word returned in the cycle of a latch is that same reference
   * - ``p_latch``
     - After a latch of the tracked counter, and until the next latch of any
       counter, its high word reads as the high word of the latched value
   * - ``p_live``
     - Without such a latch, its high word reads live, two cycles after the
       select
   * - ``p_latch_state``
     - Helper relation for the induction: the latch register, its tag and
       valid bit against the harness shadow

Code words
~~~~~~~~~~

The harness (``formal/ecc``) feeds a free 128-bit word through
``bby_ecc_encode``, inverts zero, one or two bits of the 137-bit code word at
free positions (``flips_i``, ``bit_a_i``, ``bit_b_i``) and passes the result
to ``bby_ecc_decode``. It carries the word and its flip count alongside the
two decoder stages and checks each result against them when it comes out.
Both modules and the check matrix are used at full size, and the data is free
in every case.

The proof is split into two tasks. In one run, the solver has to cancel two
53-input XOR trees over the same data bits under a flip at a free position,
and neither bitwuzla (10 minutes) nor abc pdr (5 minutes) finished. The linear
task (``bby_ecc_linear_formal``, abc pdr) proves that a code word of any data
with any 137-bit flip mask has the same first-stage syndrome as the mask
alone, which a second copy of the decoder computes. The main harness feeds
such a second copy with its own flips and assumes the relation
(``linear_right``), so the syndrome no longer depends on the data. Bitwuzla
then proves the properties below by k-induction of depth 5. Note that the
relation is proved for every word and every mask, so assuming it removes no
trace, but the prove task is only complete together with the linear task. The
cover task reaches a clean word, a corrected data bit, a corrected check bit,
an uncorrectable word and back-to-back words within 6 cycles.

.. list-table::
   :header-rows: 1

   * - Label
     - Property
   * - ``p_linear``
     - Linear task: any data with any flips has the syndrome of the flips
       alone
   * - ``p_latency``
     - ``valid_o`` follows ``valid_i`` by exactly two cycles
   * - ``p_clean``
     - A word without flips comes back as written, with a zero syndrome and
       neither flag
   * - ``p_single``
     - A word with any one of the 137 bits inverted comes back as written,
       with ``corrected_o`` and without ``uncorrectable_o``
   * - ``p_double``
     - A word with two distinct bits inverted raises ``uncorrectable_o`` and
       never ``corrected_o``, so no double error is miscorrected

The simulation run (``test_ecc_formal``) drives free data with random flips
at every position and checks the syndrome relation as an assertion. The unit
test of the decoder checks all 137 single flips of several words against its
own encoder built from the column table in the specification.

What the proofs leave out
-------------------------

* Free lists: the link RAM and the client are abstract, as described above.
  The owed link writes (``link_owed_i``) take any value, so the order of cell
  writes against splices is not proved here. The high-water mark is not
  checked.
* Sample FIFO: the proof runs at 4 words, not 16. The block inputs stay low
  and both resets happen only at the start, so the reset handshake between
  the domains is left to simulation. Synchronizer flops are plain flops, so
  metastability is not modelled. Only one 4-bit lane of each word is
  compared.
* Reorder: the RAM returns any data, so which outcome a decide gives, its
  zero count and its body are not proved. The unit testbench checks those
  against its model. The response latencies are fixed in the harness
  parameters (``INSERT_LATENCY``, ``DECIDE_LATENCY``) and must follow the
  pipeline.
* Counters: the APB access itself is not in the proof. The register block
  passes the select and the latch request, and its unit test checks the words
  on the bus. Counters other than the tracked one are checked only through
  the free choice of the tracked one. The cover task reads the word counters
  and ECC_ZEROED only at small values, and their carry into the upper half
  is left to the proof.

Simulation of the harnesses
---------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``test_cellmgr_free_formal``
     - A client with a link RAM model fills all 8,192 cells, then returns and
       allocates at random. Rests of both ports alternate with bursts on one
       port, which borrows from the other queue. A second phase trades single
       cells with almost every cell held until a one-cell pop meets a splice
       (at least once). The first run fails unless a port took the other
       queue's second cell, once beside its owner, and its last cell, and the
       second run fails unless a port took the other queue's last cell
   * - ``test_cdc_fifo_formal``
     - Random writes, reads and flushes with the writer clock faster, then
       the reader clock faster
   * - ``test_reorder_formal``
     - Random inserts and decides on all eight streams, in bursts of each
   * - ``test_csr_counter_formal``
     - Events on every input, zero runs close to 2^24 samples so that the
       lower half of a sample counter carries every few events, and selects
       held for one to four cycles with latches among them. One run tracks a
       sample counter, whose high word moves several times while latched,
       one a random counter, one a word counter and one ECC_ZEROED. The wrap
       at 2^48 is not reached in simulation, which would take 2^24 of the
       longest zero runs
