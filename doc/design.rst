Banbury-JB design
=================

Banbury-JB sits between the two fronthaul MACs and the digital up-converter
of an 8T8R radio unit. Packets arrive jittered, reordered and sometimes lost.
We store their payload in a shared cell buffer, decide for every sample
position of every stream what fills it, and play each stream through a
rational resampler so that every sample leaves on its own radio cycle. This
document explains how the units share that work. The behaviour seen at the
ports and registers is specified in the interface specification, which this
document does not repeat.

.. code-block:: text

    MAC0 ─► rx_parse ─┐                       ┌─► cellmgr (banks, link RAM, free lists)
    MAC1 ─► rx_parse ─┼── cell writes ────────┘      ▲ reads, chain returns
                      └─► window ─► reorder ◄─► playout ─► unpack ─► cdc ═╗
    timing unit ─► timebase ─► cdc (time view) ─► window, playout         ║ clk_radio
    APB4 ─► csr (registers, counters, coefficients, interrupts)           ▼
                                  DUC ◄── align ◄── src (96 multipliers) ◄╝

Clocks and resets
-----------------

The packet side, the registers and the write side of the sample FIFOs run on
``clk_pkt`` (600 MHz). The time base, the read side of the FIFOs, the
resampler and the aligner run on ``clk_radio`` (491.52 MHz). Each domain has
its own reset, asserted asynchronously and released through
``bby_sync_reset``. A domain never takes the other domain's reset directly.
It sees the peer's reset as a synchronized level, first blocks access to the
crossing and then clears its own side of it on its own clock. That way no flop
that feeds running logic changes in the middle of a setup window.

Packet side
-----------

``bby_rx_parse`` takes one 64-bit beat per cycle from its MAC and never
deasserts ``tready`` outside reset. It checks the headers as they go by,
shifts the sample bytes so that they start at byte 0 of a cell and writes
every 64-byte cell whole. The cell for the next part of the payload is taken
from the cell manager's prefetch queue before the current cell is written, so
each write carries its own link. Bytes of a cell past the end of the payload are
written as zeros, so a partly filled cell and its check bits are defined even
in the first frame after reset. A frame that ends in a drop returns the cells
it took as one chain, and an accepted one sends a descriptor to the window.
The header verdict trails the header fields by two cycles, and the token
pipeline has one stage more than it strictly needs, so the first word of an
untagged frame finds its verdict ready one cycle early.

Every cell write then passes an encode stage on its way to the write queue.
The stage registers the assembled cell and computes the check bits of its
four words from there, so the check-bit trees start at flops and do not
lengthen the merge of the last word into the cell. A write therefore reaches
the queue one cycle later than the pack unit makes it, and the descriptor
and drop queues count a write in the stage among the writes ahead of them.

An armed error injection binds to the next frame whose first beat is
accepted while no injection is bound, and ``inject_taken_o`` pulses one
cycle later. The beats of that frame carry a bound flag and a one-bit tag
down the token pipeline. We flip the tag with every bind, because the tail
of a frame whose flip is already made can still be on its way when the next
injection binds. The bound frame's writes are counted at the encode stage,
and the write with the named number leaves it with the named bits inverted
after its check bits, with a pulse on ``inject_done_o``. When the frame's
end token gets there first, ``inject_missed_o`` pulses one cycle after the
frame's outcome instead. An injection into cell 2 of a 128-byte message
therefore ends as missed, and so does any injection into a frame that is
not eCPRI.

``bby_cellmgr`` owns the 8,192 cells in eight single-port banks of
4,096 x 137 bits, arranged as two groups of four, so a cell is one row of one
group and is written or read in one cycle. Bank w of a group holds word w of
each of its cells as a code word, 128 data bits with their 9 check bits. A
bank already needed four columns of the 39-bit macro for 128 bits, so the
check bits fit in the 156 bits those columns give and no macro was added. The link RAM holds the next cell of
every chained cell. Free cells live on two linked lists in the same RAM.
Cells are handed out from a first-use counter until each has been used once,
so no initialization sweep is needed after reset. A chain of any length goes
back onto the shorter list with one link write. Splices only write a tail's
link and a list with one cell is popped without reading its link, so a pop
and a splice never touch one entry.

Popped cells wait in a prefetch queue of four for each port, and a refill
goes to the queue with fewer cells. Once the free lists are empty, the last
cells can all sit in the queue of a port that has gone quiet. A port whose
own queue is empty therefore takes a cell from the other port's queue: the
second cell while that queue holds two or more, so that both ports can take
in one cycle, or the last cell in a cycle in which its owner takes none. The
queues are shift registers with the head in slot 0, so the second cell can
leave before the head. Only the last-cell case makes one port's valid depend
on the other port's ready, and the parser's ready does not depend on its
valid, so no loop forms. A frame is then dropped as no cell only when fewer
cells wait in the two queues than ports take in that cycle. When both ports
want the last cell, the port whose queue holds it gets it.

Each bank group has a round-robin arbiter for the two port writers and the
unpack reader. Both ports' writes are registered whole every cycle, and the
grant is registered as a select with one copy per bank, which then steers the
registered write into the bank's command register. A write therefore reaches
its bank two cycles after its grant, and a read's code words leave the bank
four cycles after its grant. No handshake input of the unit fans out to the
548 bits of a cell. For the
same reason allocations and returns are added to the count of cells in use
one cycle after their handshakes. The free count stays exact, and the
high-water mark follows it two cycles late.

The link RAM is shared by link writes, pops, splices and the link reads of
unpack. Reads and the other three take turns at first place, one cycle each,
so each side gets the port at least every other cycle whatever the other
asks. Among the others, every queued link write goes first, the two ports in
turn, and pops and splices then take turns as well. This order is written
out in the cell manager itself and not left to the shared round-robin
arbiter, because a pop or splice that passed a queued link write could
follow a stale link and hand a cell out twice. The link address and write
data registers are loaded from the requests alone, and the grants only set
the enable and write strobes, which keeps the grant logic off the address
path. A read never waits for queued link writes: in the cycle of its link
read it looks the cell up in both link-write queues and takes a queued link
from there. A returned chain is spliced only after the link writes that were
queued before it, so a pop never follows a link that is still queued. The
return arbiter sees only offers that were already waiting in the previous
cycle, which keeps each source's valid off the grant path, and the two
parsers' dropped chains go ahead of the other sources of returns.

The cell manager stores the code words exactly as the parser sends them and
never computes check bits itself. On the way out, the four code words of a
read go from the bank group's output register into four ``bby_ecc_decode``
instances, which register the syndrome in one cycle and the corrected word
in the next. We free the read slot as the words enter the decoders and carry
the cell number and its link beside them for those two cycles, so a slot is
held no longer than before and the read rate is unchanged. A response
therefore comes six cycles after the bank grant, and at most 18 cycles after
unpack's request. The link still arrives before the data, because the link
read is issued no later than the bank read and its pipeline is shorter.

The response carries the corrected data, and ``poison`` marks each word that
could not be corrected. In the same cycle the unit reports the outcome of
the read on the outputs below, which the register block counts and logs.
Reads of a stream that is stopping are reported like any other.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning in the cycle of a response
   * - ``ecc_corrected_o``
     - Words of the cell with a single-bit error, 0 to 4
   * - ``ecc_uncorrectable_o``
     - Words of the cell that could not be corrected, 0 to 4
   * - ``ecc_log_valid_o``
     - At least one word could not be corrected
   * - ``ecc_log_o``
     - Group (``cell[0]``), row (``cell[12:1]``), word number and syndrome of
       the lowest-numbered uncorrectable word

For example, a read of cell 9 with one flipped bit in word 0 and two in each
of words 1 and 3 reports one corrected and two uncorrectable words, and the
log names group 1, row 4 and word 1. All four outputs are zero in a cycle
without a response.

``bby_window`` merges both ports' descriptors, computes the air time of the
first sample with ``bby_airtime`` and classes the arrival by time first. Only
messages that are on time by time reach ``bby_reorder``, which answers with
the sequence verdict. We judge time before sequence on purpose: the sequence
state changes as playout releases messages, and a class must not depend on
how full the queues happen to be.

A 40-bit carry chain does not fit a 600 MHz cycle at the slow corner, so no
time sum in the window or in playout carries across more than 20 bits in one
cycle. ``bby_airtime`` forms the frame product as one shifted copy of the
period per bit of the frame distance (the sign bit's copy subtracted),
reduces these rows together with the epoch, the offset and the sample time in
a carry-save tree, and adds the two remaining rows in two 20-bit halves over
two cycles. The window, like playout, takes the epoch from a register of its
own, because the crossing's epoch register fans out to both units and the
window's rate choice and index shift behind it missed the packet clock once
reassembly made the design larger. The index is shifted by the rate in the
second stage, beside the partial products. The frame distance is clamped from the borrow of
its lower 11 bits, with the upper bits subtracted for either borrow. The window adds each limit to the arrival time and subtracts the
bound from the air time in halves as well. Classification is bit-exact with a
plain 40-bit calculation, and an assertion in ``bby_airtime`` compares every
result with one. An insert leaves the window's queue the cycle after reorder
takes it, which keeps reorder's ready out of the queue pointers and allows
one insert every two cycles, twice the rate both ports can deliver.

``bby_reorder`` keeps per stream a head, an anchored flag and a 64-bit
occupancy map in flops, and the descriptors in a 512-entry RAM. Inserts from
the window and decisions from playout share one read-modify-write pipeline,
one operation per cycle, and a stream with an operation in flight is not
admitted again. Two copies of one message on both ports therefore meet in
order, and the second sees the first's slot taken. The lowest stored message
is found by rotating the map to the head and priority encoding, never by
searching the RAM. The head, flag and map of both requested streams are
copied into the pipeline every cycle, and the first stage uses the copy of
the request that was admitted. It therefore starts from registers rather
than from an eight-way select, and the admission choice stays out of the
path from the window's queue to the copy. The copy cannot go stale, because
nothing else of that stream is in flight until the operation writes back.

``bby_playout`` owns each stream's state and its cursor. It asks reorder what
fills the cursor only once the cursor's gate has passed, so an on-time
message is always in its slot before its positions are decided. The answer
is a release, a zero run or a discard. Releases and zero runs go to unpack as
run commands. When several streams wait, playout serves them round-robin in
ascending stream order, starting from the one after the stream served last.
Playout also runs the stop sequence of a stream. The radio side's run level
falls as the stop starts, so the aligner stops strobing while the FIFO still
holds samples, and the rest of the stop drains and flushes behind it.

The configuration, the enables, the epoch and radio time enter playout
through a register stage, because they come a long way from the register
block and the crossing. Each stream's gate offset (TA - late limit + G) is
kept in a register and added inside the air-time pipeline, so the pipeline
returns the gate itself. One pass of a stream, from its pick to the cursor
update, takes 19 packet cycles when reorder answers at once: the pick, four
cycles of air time, two for the distance to radio time, one to queue the
decide, eight in reorder and the answer, and three to act on it. A stream
whose gate has not passed can be picked again eight cycles after its pick. The
decide register is loaded only when empty, which keeps reorder's ready out of
a long path and allows one decide every two cycles.

In steady state a stream is paced by its output, not by its gate. Unpack
holds two runs per stream and the FIFO 64 samples, while the gate runs at
least late limit - G cycles ahead of the air time. In a top-level run at
61.44 Msps with a late limit of 12,288 cycles, decisions came about 10,950
cycles after the gate, some 1,200 cycles ahead of the air time. The
interface specification gives the bounds the tests may rely on.

``bby_unpack`` keeps one context per stream and turns run commands into
4-sample words for the stream's FIFO. It decodes 16-bit, BFP9 and BFP12
payload, carries BFP groups that straddle cells, and keeps a residual of up to
three samples so that runs of any length pack without a slip. It returns a
message's chain once its last sample is written. The round-robin pick of a
stream is registered, and the step is queued and its cell read issued one
cycle later. No read is picked in the cycle after a pick, which still keeps
up with the engine, because a step takes at least two cycles there. The
scheduler sees a registered copy of each queue head's kind and packing. The
pick is made by the shared arbiter (``bby_arbiter``), and the run-command,
step, read and return queues are instances of the shared FIFO (``bby_fifo``).
The decoder takes the group's shift from a register loaded one cycle ahead
and works in two stages, first the 16-byte chunk out of the window, then the
mantissas.

Every byte in the window carries the poison mark of the word it was read
from, and the carry keeps the marks of its bytes (``bby_unpack_carry``), so a
BFP group that straddles two cells or two words sees the marks of both. In
its second stage the decoder zeroes a lane whose pair has a bit in a poisoned
byte, or whose group has a poisoned shift byte. This costs one AND per sample
bit next to the mantissa shift. For example, with BFP12 the shift byte of
group 3 is byte 111, the last byte of word 2 of the second cell, so that
word zeroes all of group 3 and the five pairs of group 2 that reach into it.
The merge keeps a poison flag per residual lane and reports the number of
zeroed samples in each word it writes (``ecc_zeroed_count_o``). A word of a
stream being stopped is neither written nor counted.

The read buffer holds four responses and every request reserves its entry.
With the 18-cycle read bound a read and its step take about 22 cycles, so
four reads in flight carry 64 samples of 16-bit payload per 22 cycles,
almost twice the 1.64 samples per cycle that eight streams need. A stream's
next cell is only known from the link of the cell before it, so one stream
reads one cell at a time. We free the stream for its next pick one cycle
after its cell arrives, while the step's chunks are still being written,
and hold the words it still owes against its FIFO room, so a stream gets a
cell every 23 cycles. With eight streams reading, the four buffer entries
give each stream a cell every 44 cycles. That is plenty for 64-byte cells,
but a reassembled message in short fragments gets only their bytes from
each read, and the specification states the least bytes per cell a stream
needs (measured by ``test_bby_unpack.cell_rate``).

``bby_csr`` serves the APB4 registers with a fixed access of five cycles.
Each 48-bit counter adds to its lower half and passes the carry to the upper
half one cycle later, and the read port applies a carry that is still
pending. Reading a low word latches the high word of the same value in
``bby_csr_counters``. The ToD seconds have a latch of their own in the same
style. CORRECTED and UNCORRECTABLE add the cell manager's word counts (0 to 4)
in every cycle, and ECC_ZEROED takes unpack's count of zeroed samples.

The error log, the injection and ECC_STATUS sit in ``bby_csr_ecc``. The log
takes its word from a register one cycle after the cell manager reports it.
A word that meets the clearing commit wins over the clear, which means a word
decoded as the clearing write completes is always logged. ARM is sampled in the setup
cycle for the refusal check. A withdrawal is applied only if no parser has
taken the injection, counting a take in the commit cycle itself. The offer to
the parsers rises one cycle after ARM is set, so a frame that starts as the
arming write completes is never taken, and it falls as soon as ARM clears or
a parser takes it. A done or missed pulse clears ARM at the next clock edge. The top level gates the offer with the PORT field, and
each parser latches the fields when it takes them.

Fragment reassembly
~~~~~~~~~~~~~~~~~~~

``bby_reassembly`` sits between the two parsers and the window. The parsers
send it a descriptor for every accepted frame, whole message or fragment, and
it sends the window the same message descriptors as before. Descriptors of
both ports are taken one at a time into a table of 16 slots in flops, in two
stages. The lookup stage compares stream and sequence number with every slot
and registers the matching slot, a free slot and the earliest slot that can
be dropped. The decision stage applies the rules of the specification and
writes the table. A fragment is taken only after a cycle in which nothing was
taken, so its lookup always sees the table as every earlier descriptor left
it, and two fragments of one new message that end on both ports in one cycle
still take one slot. A whole message is taken in any cycle, only moves its
stream's newest sequence number and leaves two cycles after it was taken. A
stop or a timeout can drop the matched slot or the victim between the two
stages. A matched slot that is gone then counts as no match, and a victim
that is gone is used as a free slot. The timeout spares a slot that the
lookup has just matched until the next scan round. Either port's descriptor
is taken within two cycles in every unit test, against the eight cycles that
the parser's two-entry queue allows.

Each fragment keeps a record (head cell, tail cell, cells, bytes in the tail
cell) in a RAM indexed by slot, block and subsequence. A new fragment needs
the tail of the fragment before it and the head of the one after it in the
same cycle, so the records are written to two copies, and one copy serves
each read. Two cycles later every neighbour that was found gives a join, one
link write {tail of i, head of i + 1, bytes in that tail}, and the joins queue
for the cell manager in the order they were decided. A completed entry owes
at most the two joins of its completing fragment, and its descriptor waits in
the port's output queue until every join owed when it was queued has been
written. Whole messages queue apart from reassembled ones, so they never wait
behind a join. The descriptor shown to the window leaves a register of its
own, because a multiplexer of queue entries in front of the window's
configuration lookup missed the packet clock. A whole message goes straight
into that register when its queue is empty, and a reassembled one spends a
cycle more.

The guard G (128 radio cycles, about 156 packet cycles) must cover the path
from a last beat to the message's slot in reorder. Reassembly adds 2 packet
cycles to a whole message. A completion leaves 7 cycles after its completing
fragment is taken when its joins are written at once, and the unit bench's
longest was 13 with the cell manager taking joins at random. A completion
waits at most for the joins owed ahead of it, at most eight because a
fragment is taken only while six or fewer are owed, and the longest join wait
seen beside line-rate traffic was 6 cycles, so the whole addition stays
within about 60 packet cycles of the release 1.3 path. This is an argument
from the parts, not a measurement of the whole path at the edge of G.

Each slot owns two blocks of 32 records and fills one of them. A dropped
entry keeps its block until every chain is back, and the slot takes the next
message in its other block at once. The freeing engine takes dropped blocks
one at a time, counts the entry drop, waits for the joins already owed, then
reads the records one by one and returns each fragment's chain. A
fragment's chain stays valid after a join has written its tail's link,
because the cell manager's splice writes only the tail link of a list and
counts cells by length, so returning fragment by fragment needs no unjoin.
Fragments dropped alone are returned ahead of a dropped entry's chains,
because the intake waits on their queue. The timeout is checked by a scan of
one slot a cycle with the age subtract split over two stages by a registered
borrow, so an entry is dropped within about 20 packet cycles of its
timeout.

The length check at completion tests 12 x bytes - K x count for zero, with K
being 48, 28 or 37 for 16-bit, BFP9 and BFP12 packing, in carry-save form
with no carry chain, so it needs neither a divide nor a wide adder. The
intake registers the subsequence one-hot, and the lookup checks every slot
for a duplicate, a malformed fragment and completion beside the match, so the
hit only picks the result. The lookup compares a
fragment's sequence number with the newest number of every stream and with
the decision in flight at once, and a one-hot stream from the intake
register picks the result, because a select from the encoded stream drove
about 65 loads in front of the subtract.

The cell manager gives every link entry a byte count of 7 bits beside the
next pointer, in the spare columns of the link macros. Port link writes and
splices store 64 and joins their own count. Reads return the count with the
link. The ports' link writes still go first. Joins then alternate with pops
and splices, and they also wait behind pops and splices while either port's
prefetch queue holds fewer than two cells. Alternation alone still starved
the ports in a burst of joins beside one-cell fragments at line rate (18
frames dropped as no cell in ``test_bby_cellmgr.join_burst_at_line_rate``),
and joins ahead of pops dropped 412 of 1,241 frames in the same test. The
join handshake completes in the cycle in which the link port grants it, and
the RAM is written in the next cycle ahead of every later access, so the
reassembly unit counts a join as written when it is accepted.

Unpack takes each cell's byte count from its link, except for the message's
last cell, which it treats as 64 bytes long while the samples left end the
step. The last cell's link entry is stale, left by an earlier use of the
cell, and an assertion checks a count of 1 to 64 on every other cell. The
carry now holds up to three bytes of a 16-bit sample as well as a block
floating point group, and a group can run over any number of short cells.
A step of a one-byte cell in the middle of a group only fills the carry and
sends no chunk. The frame and switch tags wait for the first step that sends
a sample. The step engine moved out of ``bby_unpack`` into
``bby_unpack_engine``, and its constants and planning functions into
``bby_unpack_pkg``.

Queues at line rate
~~~~~~~~~~~~~~~~~~~

A MAC cannot be held off, so every queue between a MAC and the buffer must
hold at the worst legal traffic, which is both ports at one beat per cycle
with frames back to back. We size the queues from these facts:

* A 60-byte frame is 8 beats and has one cell. Word k of an untagged payload
  leaves the realigner with beat 4 + k, and a cell is written with its
  eighth word or with the last word, so cells of a frame are 8 cycles apart,
  except that the last one can follow a full one on the next cycle.
* The next frame's first write comes at least 3 cycles after the previous
  frame's last, because the payload of a later fragment starts after 3
  header beats (5 for a message or fragment 0). Any three writes of a port
  therefore span at least 4 cycles, and link writes (full cells only) are at
  least 8 cycles apart. The parser's write queue still holds with a write
  taken only every 4 cycles (``test_bby_rx_parse.test_fragment_line_rate``).
* A frame of c cells costs the link RAM c pops, c - 1 link writes, one splice
  and at most c reads. Two-cell frames of 14 beats are the worst case, at
  2 x 6 / 14 = 0.86 accesses per cycle for both ports.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries
     - Bound and reason
     - Shown by
   * - Parser cell writes
     - 2
     - The bank group grants a write within 3 cycles, round-robin among three
       requesters and never held off by a link-write queue. A pair of writes
       one cycle apart is done 6 cycles after the first, when the next can
       come at the earliest.
     - ``test_bby_cellmgr.line_rate_multi_cell_frames`` (2 entries at most),
       ``test_bby_rx_parse.test_line_rate_accept_and_drop`` (a write taken
       only every 4 cycles)
   * - Cell manager link writes, per port
     - 2
     - Link writes of a port are at least 6 cycles apart and each gets the
       link port within 4 cycles (its turn every other cycle, one write of
       the other port ahead of it), so the queue holds at most one.
     - The line-rate tests (1 entry at most)
   * - Parser dropped chains
     - 2
     - One chain per frame, so at least 8 cycles apart. While a parser's
       chain is offered, the other sources are held back, so a drop waits
       only for the splice in progress and the other parser's drop. The
       longest wait seen in the cell manager's line-rate tests (seed 1) was
       7 cycles.
     - The line-rate tests of the cell manager with every source returning,
       ``test_bby_rx_parse.test_line_rate_accept_and_drop`` (ready after up
       to 8 cycles)
   * - Parser descriptors
     - 2
     - One per accepted frame, at least 8 cycles apart. The queue holds while
       the window takes a descriptor within 8 cycles.
     - ``test_bby_rx_parse.test_line_rate_accept_and_drop``
   * - Cell reads
     - 4 slots
     - A read gets the link port within 2 cycles and its bank within 3, and
       at most three reads are ahead of it, so it answers within 14 cycles of
       acceptance whatever the ports write. The bound is 16.
     - ``test_bby_cellmgr.stress_traffic`` (both ports writing back to back),
       the line-rate tests
   * - Prefetch, per port
     - 4
     - A port takes at most one cell every 6 cycles. No frame at line rate
       found its prefetch queue empty.
     - The line-rate tests
   * - Chain returns of window, playout and unpack
     - none
     - These sources wait as long as needed and are served after the parsers.
     - ``test_bby_cellmgr.line_rate_min_frames`` (every stream stopping at
       once)

The figures for dropped chains, descriptors and the prefetch come from
simulation at the worst rates, not from a proof.

Crossing
--------

``bby_cdc`` holds one Gray-pointer FIFO of 16 words (64 samples) per stream,
the crossing of radio time and frame epochs to the packet side, the period
and frame number updates, the run handshake of every stream and the event
counts of the radio side. The crossing paths and the reason each one is safe
are listed in the CDC notes.

Radio side
----------

``bby_timebase`` counts radio cycles and frames. ``bby_src`` is the
resampler: one block of one stream per cycle, M samples in and L samples out,
following the optimum polyphase realization of "Polyphase Realisation of
Fractional Sample Rate Converters" (Section 2). It leaves its sums exact, and
a block leaves the engine eight cycles after its grant (``SRC_LATENCY``).

The scheduler grants one stream per cycle through the shared round-robin
arbiter (``bby_arbiter``), among the streams with a ready block and room for
L more outputs in their output buffer. The room is decided a cycle ahead from
the outstanding count. Every grant of a block or a skip also goes to the
stream's aligner as a grant notice. A skip request takes a ready block only
once that block has waited for the engine since the stream's last grant. A
stream that the engine serves at once therefore never skips, and pays what
it owes by dropping computed samples, which costs it no more time than a
skip would, since the history takes M + 1 cycles per block either way.

The aligner marks a request as short when the debt it projects is below L.
We take a short skip only while the engine is full, that is when a block or
a skip was granted on each of the eight cycles before. Elsewhere a collision
with another stream delays a block by a cycle or two, and skipping it would
send up to L - 1 zeros beyond the debt. A skip has to count as well, because
a stream catching up on a full engine leaves the engine idle in the cycle of
its skip. Counting grants alone refused the next short skip after every
skip, and four 4/1 streams on a full engine then sent last-guard zeros until
the next frame. The full flag is a single register fed by the grants and
skips, so the skip decision still sees flops only. Eight 3/2 streams from
122.88 Msps or four 4/1 streams fill every cycle, so a fully loaded engine
keeps taking short skips as before. While one stream of such a load
runs dry the engine does have idle cycles, and its recovery may then take a
skip more or less than before, within the same bounds.

Tap t of the filter serves output l of a block when t mod L = (lM) mod L, so
we sort the 48 complex MAC slots by that residue and every residue owns a run
of neighbouring slots. Products are first summed into 20 fixed groups of
slots that no L splits (atoms), and each output lane then adds the atoms of
its run. We chose this over a masked adder tree per output after synthesizing
both.

The engine is cut into modules with a register at every border, so that each
one can be synthesized and proved equivalent on its own:

.. list-table::
   :header-rows: 1

   * - Cycle after the grant
     - Module
     - Work
   * - 1
     - ``bby_src_route``, ``bby_src_engine``
     - Grant and ratio registered, coefficient set as one select per group
       of four taps
   * - 2
     - ``bby_src_route``
     - Window and coefficients spread over the slots, coefficients recoded
       into nine radix-4 digits
   * - 3
     - ``bby_src_multiply``
     - Six partial products per slot and channel, an 8-bit piece of the
       sample times three digits
   * - 4 to 8
     - ``bby_src_reduce``, one per channel
     - Products, atoms, each lane's run of atoms in every group of three,
       lanes, and the exact sums in output order

``bby_src_engine`` carries the stream, ratio and frame tag of each block
alongside the data and drops every block of a stream that is cleared, the
one in its output cycle included.

Synthesis builds every sum as small as its own layout estimate allows, and
its timing report then sees each wide fan-out without the buffers that layout
adds. A 40-bit carry chain, or a recoding step behind a register that drives
a few hundred bits, therefore does not fit one cycle at the slow corner. The
trees keep every sum as three 14-bit words, the lower two with three spare
bits for carries, and a word hands its carries to the next word one stage
later, so only the last stage propagates a carry across words. Each tree
decodes its own run selects and output order, and the routing registers its
own one-hot copy of the grant, which keeps those registers next to the logic
they drive. For example, an atom of six products enters its lane's group sum
as two 17-bit words and a top word, and its carries reach the middle and top
words of the group sum in the next stage.

A select that drives several hundred bits does not fit the cycle either, so
the lane masks and the coefficient set are split up. The atoms that a lane
owns within a group of three always form one run, so every tree sums each run
of every group once and each lane then picks its run. The selects thus act
after the adders instead of masking their inputs. The routing registers the
coefficient set as one select per set and group of four taps, and a select is
set only where its group holds a tap within the set's tap count. The selects
therefore differ, synthesis keeps them apart, and each drives four
coefficients. The tap count is read in the grant cycle for the selects and a
cycle later for the taps within a group, which is safe because neither it nor
the coefficients can be written while a running stream uses the set.

The phase of a block moves its coefficient set up the slots. With the slots
laid out by residue for L, the routing at phase φ is the routing at phase 0
with every tap index raised by φ, so the slot that holds tap t at phase 0
takes h[t - φ], and the slots of taps below φ take zero. The window and the
trees do not change. We register the phase with the grant like the set, as
one select per group of four taps and per phase, set only where the group
still reads a tap of the set at that shift, and put the shift between the set
select and the L select. The shift must not cost an engine cycle, because the
output buffer has no sample to spare at one output per cycle and the stated
grant-to-buffer latency rests on the eight engine cycles. Folding (L, φ) into
each slot's coefficient select was also built. It came out larger and slower
than the cascade, so it was not kept.

.. list-table:: Resampler alone, slow corner, 2.035 ns
   :header-rows: 1

   * - Structure
     - Cells
     - Area (um2)
     - Slack (ps)
   * - Three-word trees, eight cycles, phase shift after the set select (built)
     - 209,677
     - 30,929
     - +60
   * - The same without the phase
     - 203,527
     - 30,253
     - +21
   * - The same, (L, φ) folded into each slot's coefficient select
     - 216,405
     - 31,973
     - +14
   * - Residue-sorted slots, fixed groups, lane masks, five cycles
     - 154,485
     - 21,713
     - +66
   * - Tap order, masked tree per output
     - 201,346
     - 26,891
     - +22

The rows are measured by ``make synth-unit UNIT=bby_src``, the last four on
versions of the engine that were not kept. Builds of one structure differ by
about 40 ps between versions of the RTL. For example, the built engine gave
+4 ps with 201,869 cells at an earlier release. The slack is synthesis's own
layout estimate, which it spends on area. In full-size synthesis the timing
report gives the five-cycle engine -217 ps on its product and lane paths and
the built one +110 ps at its worst path, a window read in the routing. Most
of the extra area is in the multiplier array, whose partial products are
registered, and in the carries that the trees keep.
``bby_align`` applies the gain, rounds once, saturates, buffers the outputs
and strobes them on the stream's cadence. It also checks alignment at every
frame, sends last-guard zeros and asks the resampler to skip blocks when a
stream cannot pay what it owes from blocks already granted.

The gain takes eight cycles from the resampler's output, its input register
included (``ALIGN_GAIN_LATENCY``). The 40-bit sum is cut in three slices and
the gain in three pieces, so the first stage multiplies only 13 x 6 bits, and
the partial products are added back in short adds, with a sticky bit for the
product bits below the rounding point. The products are written as sums of
shifted rows rather than with the multiply operator, which synthesis built
with a recoded gain that loaded the gain copy too heavily. Each of the 16
gain instances keeps its own copy of the gain, because a single register
would drive the partial products of all of them. An instance loads its inputs only for a block that
uses its output, and the Q instances also load between blocks, so that
synthesis cannot merge the copies again. Skip notices are delayed by the
engine latency plus the gain, so they still reach each stream in order with
its blocks.

Each stream decides its strobe from registered state alone. Owed samples are
dropped in the cycle in which they become available (a written block, or a
mark found by a flush), so outside a flush debt is only ever owed with an
empty buffer and a strobe only reads the head entry. The flush search for
the next mark runs one cycle ahead of its use, and a mark found in a cycle
with a write is taken in the next cycle. The search finds the lowest set bit
with a tree of halves rather than a priority chain. It runs both for a
buffer within one lap and for a wrapped one, and the wrap bits of the
pointers only select the result. The debt after each possible strobe outcome
is formed in parallel, and the strobe decision selects one. The payment only
reaches the low seven bits of the debt, whose high bits take a copy stepped
by the carry. The mark at the head is only read at the first strobe of a
frame, where it chooses between a restart and a sent sample, so it never
reaches the debt adders. The frame window, the countdown load, the empty
flag and the payments of a skip are prepared a cycle ahead. So are the two
facts the strobe decision needs from the head entry, its frame mark and
whether zeros are still owed for its gap. They are kept in two flags for the
entry that will be at the head in the next cycle, with a bypass for an entry
written in that cycle, so the decision and the output gate read flops and
never the buffer. An assertion compares both flags with a direct read of the
head entry wherever the decision uses them. In release 1.2 the read of the
head entry's gap and its compare sat in front of the output register and
missed the radio clock by 4.6 ps in full-size synthesis. The buffer writes
take their lane from a one-hot register of their own, and the sample read
its index from a negated copy of the head, which keeps the wide decoders off
the pointers. The flush search takes the entries at or above the head from
the head's high and low bits, decoded into flops of their own, and those
below the tail from a decoded copy of the tail, and the mark distance is
compared with the next skip's L a cycle ahead. Both paths moved past the
radio clock when the design grew with reassembly. Stream control and the cadence are in
``bby_align_cadence``, the flush search in ``bby_align_search`` and the
switch state in ``bby_align_switch``. Most of a stream's flops (1,280 of
about 1,330) are in its 32-entry buffer.

At the first strobe of a frame whose mark is not at the head, the mark found
by the search of the previous cycle is sent if it still lies between head and
tail, and the entries before it are dropped. This is the case after an early
pulse whose new frame has already reached the buffer, and it needs a second
read multiplexer on the registered search result. The jump sets the same
sent-mark flag as a mark sent from the head. The search result of the
following cycle was formed before the jump and still points at the mark
just sent, so the flag keeps a first strobe on the next cycle from sending
it again. The cadence never gives two first strobes that close, and an
assertion checks the flag every cycle rather than relying on that.

``bby_align_credit`` holds the skip request and the credit released to the
scheduler. It counts the outputs of every grant notice until the block or the
skip reaches the buffer, 16 cycles later, and asks for skips while the debt
is larger than the fill plus those outputs, less the strobes due within the
16 cycles. The due count comes from a constant table indexed by rate, L and M,
so no divider is built, and the margin is formed from registers with the
cycle's notice only choosing the threshold. A request is sent with a short
flag when the margin is below L or when only an empty-buffer strobe holds
it. For example, a 3/2 stream that owes one sample with one block in flight
and an empty buffer has a margin of 1 + 6 - 3 = 4 and asks for a whole skip.
With two blocks in flight its margin is 1, and the request is short. Two
cases need more than that count. A stream on a full engine whose blocks each
land one strobe late sends a zero and pays it with the same block, so its debt is never seen in a
register. A strobe that finds the buffer empty therefore asks for a skip until
one is taken. A skip for less than a block of debt must then be followed by a
granted block before the next, because a stream whose ready block waits for
its turn would otherwise skip every block and never compute again. Both were
found by the unit tests at full engine load.

Hitless switching
-----------------

A switch touches every unit from the registers to the aligner, but each only
a little. The registers check the arm and hold the pending values, the
window and playout take the rate of each frame, a flag on sample 0 of frame S
rides with the samples to the resampler, and the resampler and aligner
change over block by block. The switch values reach the aligner straight
from the registers as quasi-static values, like the stream configuration,
and only the arm level and the taken event cross through ``bby_cdc``.

Registers
~~~~~~~~~

The switch registers sit in ``bby_csr_switch``. Each stream keeps its pending
values, the frame of its latest arm, the armed flag and a count of the cycles
since the flag last fell. A write of SWITCH with ARM set is the one access
that takes longer than five cycles. It holds five more wait states, so
``pready_o`` rises nine cycles after the setup cycle, and the frame checks
run in a pipeline over that time. We take FRAME_NOW, the epoch and period of
the latest pulse, the time view and the stream's TA and early limit in the
first access cycle. The product d(S) x P enters a carry-save tree as one
shifted copy of the period per distance bit, together with TA, minus the
early limit and minus the time since the epoch. The sign of that sum,
resolved in two halves, tells whether the window of sample 0 of frame S has
opened, and no stage holds a multiplier's carry chain.

.. list-table::
   :header-rows: 1

   * - Cycle after setup
     - Arm write
   * - 1
     - Address and data captured, frame distances and times taken
   * - 2 to 4
     - Window tree, then its low and high halves, with the distance and arm frame rules
   * - 5 to 7
     - Pending rules and budget settle, and join the window result at the end of cycle 7
   * - 8
     - Armed, low time, running and event stops judged, commit
   * - 9
     - ``pready_o``, ``switch_armed_o`` rises

``bby_csr_enable_check`` runs its rules once more on the pending view of the
stream of the current access, which is CFG with the pending rate, L, M and
coefficient set. The budget moved to ``bby_csr_budget`` and counts in units
of 491.52 MHz / 11,289,600, a multiple of every M x cps x L that a switch can
produce, so the old, new and junction rates are exact integers. The junction
rate comes from a table of 11,289,600 / (4 x M_old x L_new), times L_old and
shifted by the old rate. We form the largest of the three rates only for the
stream of the access and store it when the arm is accepted. The running sum
then takes the stored value for every stream counted as armed and the own
rate for every other running stream. For example, a stream at 4/1 from
122.88 Msps that arms 1/1 from 122.88 Msps counts as a whole engine, because
its junction rate is 1. A stream stays counted for seven cycles after its
switch clears, while its own rate follows a taken switch's new CFG, so an
enable or arm checked in those cycles sees the larger load.

Everything that depends on the armed flag is judged in the commit cycle: the
refusals of PENDING_CFG, PENDING_GAIN and SWITCH, and of the taps and tap
count of a set that an armed stream names. A take is the registered
``switch_taken`` event of an armed stream. A stop in the same cycle turns it
into a cancel, where a stop is the write that clears ENABLE, the registered
arm-missed event or the rise of the synchronized radio reset, the same three
that clear ENABLE. ``switch_taken_o`` is high in the take cycle, and CFG,
GAIN, SWITCH_DONE and the interrupt status change at its end. After the flag
falls, an arm completes only once the flag has been low for eight cycles.
Because every arm write is the longest access, this refuses exactly an arm
whose stream was still armed in its first access cycle.

Window and playout
~~~~~~~~~~~~~~~~~~

Across a hitless switch the window classes every message by the rate of its
own frame. ``bby_window_rate`` keeps two boundaries per stream, each a switch
frame with the rate in force before it. A boundary is pushed in the cycle of
``switch_taken_i``, when CFG still shows the old rate, a third take shifts the
oldest one out, and a boundary is dropped once FRAME_NOW is 16,384 to 32,767
frames past it. All of them are cleared while the stream is not active. When
a descriptor is accepted we copy its stream's arm flag, switch frame, rates
and boundaries into a register. In the next cycle we choose the pending rate,
the rate before the older or the newer boundary, or CFG's rate, and that rate
sets the sample offset in the air-time pipeline and the frame length of the
misplaced check. The window's latency does not change.

We never form the signed frame distances. Both frames are compared on the
frame-number circle cut half a range behind FRAME_NOW, where their order is
the order of their distances, so the choice is three parallel 16-bit compares
instead of two subtractions and a compare in a row. For example, with
FRAME_NOW at 100 the cut lies at 32,868, and frame 65,500 (a distance of -136)
correctly comes before frame 3 (a distance of -97), although it is the larger
number.

Playout needs no boundaries, because its cursor has reached sample 0 of S by
the time the switch is taken. ``bby_playout_rate`` registers for every stream
whether the cursor's frame is at or after S, in the cycle the cursor loads a
new frame, together with that frame's length. While the switch is armed the
gate, the frame length and the zero runs of such a frame use the pending
rate. The arm falls in the same cycle as CFG takes the new rate, and both
values are formed from one cycle's arm flag and CFG, so a taken switch
changes neither of them. The run whose first position is sample 0 of S
carries ``switch_flag`` while the switch is armed, whether reorder answers
with a release or a zero run.

We carry the switch flag of a run command exactly like its frame tag. The
engine keeps ``run_cmd_t.switch_flag`` for the first step of the run only,
the decoder passes it beside the frame tag through both of its stages, and
the merge sets ``sample_word_t.switch_flag`` on the lane that the frame tag
picks, which is the lane of the run's first sample. When that sample has to
wait in the stream's residual, the residual keeps the flag on its lane and
writes it out with the next word. For example, after a 6-sample message the
residual holds two samples, so a flagged zero run that follows puts its flag
on lane 2 of the next word. A stop clears the residual, and a flag still
waiting there is dropped with its sample. Every flagged run starts a frame,
so a flag never appears without the frame tag on the same lane. An assertion
checks this at the command input and again at the FIFO write.

Resampler
~~~~~~~~~

Every block of the resampler carries its own L, M and coefficient set, which
the stream's history registers when the first input of the block enters. We
take the switch values (``switch_cfg_i``) when that input carries the switch
flag of an armed switch, or when the stream has already switched, and the
stream's own values otherwise. A stream counts as switched from the grant or
skip of its flagged block until ``switch_armed_i`` falls, and the aligner
drops it in the cycle in which its shadow configuration takes the new values.
Readiness counts the block's own M, and the routing, the engine and the
scheduler take the block's registers with the grant, so nothing reads the
stream configuration once a block has started. The scheduler decides room a
cycle ahead and gets the L of the next cycle's block for it, which differs
from the current L only in the cycle in which a first input enters. For
example, a 3/2 stream that switches to 4/1 with 29 outputs outstanding holds
its flagged block until one more output has left. The history line is not
touched by the switch, so the first new blocks read the old inputs behind the
flag. ``grant_switched_o`` and ``block_o.switched`` mark a block that uses
the switch values while the switch is armed, and a flag at the FIFO head of a
running stream with no switch armed fails an assertion.

Aligner
~~~~~~~

Each stream keeps its switch state in ``bby_align_switch``. A rising edge of
the synchronized arm captures the switch values and frame S while the stream
runs, and the captured copy and the armed state go to the resampler. An edge
that comes while the stream is stopped is ignored, so a switch can only be
armed again by a new edge. The cadence takes the ratio of every frame window
at its first strobe. The window's L, M x cps and starting phase are prepared
two cycles ahead from the shadow, or from the captured values for the first
frame at or after S while armed. The strobes of frame S - 1 that fall after
the pulse of S therefore keep the old spacing. The due-strobe count of the
skip requests follows the same cadence in force.

A block takes the captured gain when the resampler marks it as switched and
the shadow gain otherwise. Every grant notice adds the L of its own block to
the outputs in flight, and every landing takes away the count of the block
or the L of the skip. A skip carries its switched bit along the skip delay
line, and its L is resolved two cycles before it lands, so the payment search
still reads a register.

The switch is taken once the cadence has switched and one grant latency (16
cycles) has passed since the first notice of a switched block. Blocks and
skips granted before the flagged block read the shadow's gain and L only
when they land, and the wait lets the last of them land before the shadow
changes. In the normal case the flagged block is granted well before frame S
starts, and the switch is taken one cycle after the first strobe of S. If
the flagged block is granted 120 cycles into S instead, the switch is taken
17 cycles after that grant. In the cycle of the event the shadow holds the
new rate, L, M, coefficient set and gain, and the armed state is low. A fall
of the arm while armed, a stop, a packet reset and a radio reset all clear
the state without an event.

Internal interfaces
-------------------

Every handshake is valid/ready. A transfer happens on a cycle where both are
high, valid never waits for ready, and the payload is stable while valid is
high and ready is low.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Carries
     - Rule
   * - cellmgr
     - rx_parse
     - Free cell per port
     - A prefetch queue per port, and a port with an empty queue takes from the other. No cell in either, no valid
   * - rx_parse
     - cellmgr
     - Cell write with link
     - Accepted within 3 cycles. The parser needs one every 4 cycles per port
   * - rx_parse, window, playout, unpack, reassembly
     - cellmgr
     - Chain return
     - Every cell but the tail has its link written before the return
   * - reassembly
     - cellmgr
     - Join (link of a fragment's tail with its byte count)
     - Accepted in the cycle the link port takes it, and written ahead of
       every later access
   * - unpack
     - cellmgr
     - Cell read
     - In-order responses with corrected data, poison and link within 18
       cycles, no backpressure
   * - rx_parse
     - reassembly
     - Descriptor of a message or a fragment
     - All cell writes of the frame done before it is sent. Taken within 8
       cycles
   * - reassembly
     - window
     - Descriptor
     - A reassembled message only after its joins are written
   * - window
     - reorder
     - Insert, verdict
     - One verdict per insert, in order
   * - playout
     - reorder
     - Decide, outcome
     - One outcome per decide, in order. At most one in flight per stream
   * - playout
     - unpack
     - Run command
     - Sent only when the stream's two-entry queue has room
   * - unpack
     - cdc
     - 4-sample word
     - One per cycle, never more than the free count
   * - src
     - align
     - Block of L exact sums
     - Credits keep the output buffer from overflowing

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Resource
     - Demand
     - Capacity
   * - Port ingress
     - 25GbE is 0.65 beats per cycle
     - 1 beat per cycle
   * - Bank group accesses
     - 0.25 row writes and 0.1 row reads per cycle
     - 2 per cycle
   * - Link RAM
     - 0.86 accesses per cycle at worst (two-cell frames at line rate), 0.75
       for one-cell fragments at line rate (a pop, a read and a join or a
       splice each)
     - 1 per cycle
   * - Buffer at the performance point
     - 3.93 GB/s for about 103 us, about 420 KB
     - 512 KB
   * - Resampler blocks
     - 8 x 61.44 M per second
     - 491.52 M per second
   * - Unpack
     - 1.64 samples per cycle
     - 4 per cycle

Memories
--------

Arrays over 4,096 bits go through ``bby_ram_sp`` to the ASAP7 fakeram
macros: the payload banks, the link RAM, the descriptor RAM and the two
copies of the reassembly records (1,024 x 38 bits each, one
fakeram7_2048x39). The platform
has no macro of those shapes, so the wrapper tiles fakeram7_2048x39 and
fakeram_256x128 and registers the tile multiplexer, for a read latency of two
cycles. Every write is a whole word, so no write mask is needed. Arrays that
are read whole every cycle (FIFOs, histories, coefficient sets, output
buffers and counters) are register arrays.
