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
each write carries its own link. A frame that ends in a drop returns the cells
it took as one chain, and an accepted one sends a descriptor to the window.

``bby_cellmgr`` owns the 8,192 cells in eight single-port banks of
4,096 x 128 bits, arranged as two groups of four, so a cell is one row of one
group and is written or read in one cycle. The link RAM holds the next cell of
every chained cell. Free cells live on two linked lists in the same RAM.
Cells are handed out from a first-use counter until each has been used once,
so no initialization sweep is needed after reset. A chain of any length goes
back onto the shorter list with one link write. Splices only write a tail's
link and a list with one cell is popped without reading its link, so a pop
and a splice never touch one entry.

``bby_window`` merges both ports' descriptors, computes the air time of the
first sample with ``bby_airtime`` and classes the arrival by time first. Only
messages that are on time by time reach ``bby_reorder``, which answers with
the sequence verdict. We judge time before sequence on purpose: the sequence
state changes as playout releases messages, and a class must not depend on
how full the queues happen to be.

``bby_reorder`` keeps per stream a head, an anchored flag and a 64-bit
occupancy map in flops, and the descriptors in a 512-entry RAM. Inserts from
the window and decisions from playout share one read-modify-write pipeline,
one operation per cycle, and a stream with an operation in flight is not
admitted again. Two copies of one message on both ports therefore meet in
order, and the second sees the first's slot taken. The lowest stored message
is found by rotating the map to the head and priority encoding, never by
searching the RAM.

``bby_playout`` owns each stream's state and its cursor. It asks reorder what
fills the cursor only once the cursor's gate has passed, so an on-time
message is always in its slot before its positions are decided. The answer
is a release, a zero run or a discard. Releases and zero runs go to unpack as
run commands. When several streams wait, playout serves them round-robin in
ascending stream order, starting from the one after the stream served last.
Playout also runs the stop sequence of a stream.

``bby_unpack`` keeps one context per stream and turns run commands into
4-sample words for the stream's FIFO. It decodes 16-bit, BFP9 and BFP12
payload, carries BFP groups that straddle cells, and keeps a residual of up to
three samples so that runs of any length pack without a slip. It returns a
message's chain once its last sample is written.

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
a block leaves the engine five cycles after its grant (``SRC_LATENCY``).

Tap t of the filter serves output l of a block when t mod L = (lM) mod L, so
we sort the 48 complex MAC slots by that residue and every residue owns a run
of neighbouring slots. Products are first summed into 20 fixed groups of
slots that no L splits, and each output lane then adds the groups of its run.
We chose this over a masked adder tree per output after synthesizing both.

.. list-table:: Resampler alone, slow corner, 2.035 ns
   :header-rows: 1

   * - Structure
     - Cells
     - Area (um2)
     - Slack (ps)
   * - Residue-sorted slots, fixed groups, lane masks (built)
     - 154,485
     - 21,713
     - +66
   * - Tap order, masked tree per output
     - 201,346
     - 26,891
     - +22

The first row is measured by ``make synth-unit UNIT=bby_src``. The second was
measured on a version of the engine that was not kept.
``bby_align`` applies the gain, rounds once, saturates, buffers the outputs
and strobes them on the stream's cadence. It also checks alignment at every
frame, sends last-guard zeros and asks the resampler to skip blocks when a
stream owes dropped samples.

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
     - A prefetch queue per port. No cell, no valid
   * - rx_parse
     - cellmgr
     - Cell write with link
     - Accepted at least once every 4 cycles per port
   * - rx_parse, window, playout, unpack
     - cellmgr
     - Chain return
     - Every cell but the tail has its link written before the return
   * - unpack
     - cellmgr
     - Cell read
     - In-order responses with data and link, no backpressure
   * - rx_parse
     - window
     - Descriptor
     - All cell writes of the message done before it is sent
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
     - about 0.77 accesses per cycle at peak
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
macros: the payload banks, the link RAM and the descriptor RAM. The platform
has no macro of those shapes, so the wrapper tiles fakeram7_2048x39 and
fakeram_256x128 and registers the tile multiplexer, for a read latency of two
cycles. Every write is a whole word, so no write mask is needed. Arrays that
are read whole every cycle (FIFOs, histories, coefficient sets, output
buffers and counters) are register arrays.
