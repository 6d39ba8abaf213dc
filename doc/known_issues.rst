Known issues
============

This page lists the tests that fail, and what is weak, unmet or not yet
built, one line and a reason each. The failing tests are also named in
``dv/known_failures.txt``, so ``make test`` reports them without failing.

Failing tests
-------------

No test of ``make test`` fails at this release, so ``dv/known_failures.txt``
lists none.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Full-size synthesis (``make synth``)
     - Met. The whole design synthesizes to 639,846 cells and 337,555 um2
       with macros, both clocks meet at the slow corner with no failing
       endpoint (+44.6 ps on ``clk_pkt``, +163.4 ps on ``clk_radio``), and
       every crossing meets one receiving period. Four builds on the way to
       the final RTL failed on paths that the corrections moved (the
       parser's descriptor queue head, the cell manager's prefetch queues,
       the parser's header fields, and reassembly's joins owed with the
       window's not-expired flags), and each was mended in the RTL
       (``syn/README.rst``). The window's flags at +44.6 ps are still inside
       the spread of about 200 ps between builds.
   * - Layout (``make pnr``)
     - All twelve units were laid out again from the final netlist under the
       new constraints. Each routes with no unrouted net and no router DRC
       violation, meets setup and hold at the slow and fast corners (worst
       setup +63.9 ps in ``bby_cdc``, worst hold +7.5 ps in ``bby_reorder``),
       keeps every crossing within its share, and is proved equal to its RTL
       in 35 checks. Paths between units are checked by layout only against
       the port budgets, and by full-size synthesis. Only the first parser
       instance is laid out.
   * - CI time
     - Met. ``.ci/run`` on a clean clone with an empty ``HOME``, held to two
       cores with ``taskset``, passed in 48.3 minutes (746 tests, coverage,
       formal and the 67 mutant rows), beside the gate-level test for its
       first 35 minutes. Release 1.3 took 70.7 minutes in the same way.
   * - Gate-level top-level test
     - Passed. ``make gate-test`` (``test_bring_up`` at a frame period of
       1,344 radio cycles, four threads, the shipped budget of 9,000 s)
       passed on the final netlist in 47 minutes, comparing 1,512 strobes of
       stream 3 with none differing, beside layout and CI. The test sends
       whole messages only, so no fragment is joined at gate level. The full
       13,440-cycle frame of ``make test`` was not run on the netlist, and
       only the synthesized netlist is simulated, not the routed netlists.
   * - Paths between units
     - Layout unit by unit times no path that crosses a unit border, and
       full-size synthesis times them without the buffers that layout adds.
       The weakest is a round trip from a parser's write queue through the
       cell manager's write ready into the first parser's dropped-chain
       queue: +12.2 ps in a timing run of the release 1.4 netlist as written,
       which counts its 192-load net unbuffered. No such run was made on the
       final netlist. A change that takes the write
       ready from a register of the cell manager was made and tested but not
       taken, because the sign-off had started.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Counters that the specification bounds but does not fix
     - The specification bounds a playout decision from its gate below and
       from the resampler's need above (Banbury-JB interface specification,
       section Decision time). A stream is held back by its output in steady
       state, so where a decision falls between the two depends on the FIFO
       and not on the ports. The model predicts each counter as a range from
       the two bounds, and the top-level tests compare exactly where the
       range is one value. Zero-filled samples of a stream waiting in a gap,
       discards by a stop in the middle of a message, and the number of
       last-guard zeros after an early pulse are checked against their
       ranges.
   * - Quantities the specification leaves open
     - The specification bounds the last-guard zeros of a stream whose
       fragments break the rule under Short fragments only before the gate of
       the first such message, and leaves the class order of a reassembled
       message against later arrivals free, without a bound on its join
       wait. HIGH_WATER follows the cell count two cycles late, which the
       specification does not state. The tests allow 256 cycles from an
       event to ``irq_o``, far more than the specification's 9, and check
       NO_CELL counts and HIGH_WATER by relation only.
   * - Counter wrap
     - The 48-bit carry, wrap and read latch are proved at full width
       (``formal/csr_counter``) and not simulated, because a wrap needs about
       2^24 events per half.
   * - Random initial state under Verilator
     - Verilator also randomizes the testbench's inputs and reads ``disable
       iff`` from sampled values, so the random-initial-state lines fail at
       time 0 there. The coverage flow runs them from zero state. The main
       simulator runs them from random state.
   * - Branches in functions under Verilator
     - Verilator does not count an ``if`` or ``case`` arm that ends in
       ``return`` inside a function, which leaves a few branches of
       ``bby_csr``, ``bby_src_multiply`` and ``bby_unpack`` uncounted.
   * - Formal sizes
     - The free lists and reorder are proved at full size with one tracked
       element, because their sizes come from the package. Reorder's decide
       outcomes are not proved (the RAM data is free in the proof), and the
       FIFO's cross-domain reset handshake is left to simulation.
   * - Queue bounds at line rate
     - The bounds of the parser's dropped-chain and descriptor queues and of
       the prefetch queues are shown by directed tests at the worst legal
       traffic (``test_stress.test_back_to_back`` and the line-rate unit
       tests), not by a proof.
   * - Mutant M14
     - Waived, the one waived row: the fault changes STATUS.UPDATE only in
       the cycle after an update that the crossing drops during a radio
       reset, which the specification leaves open, so a test could only copy
       the design's answer (``dv/mutants/waivers.txt``). The proofs of M53
       and M62 assume reset in the first two cycles and equal contents of
       the flops without reset in both copies, and M53 is proved on one
       stream of the aligner.
   * - Aligner recovery at the ports
     - Only fragments that break the rule under Short fragments make a
       stream's FIFO run dry from the ports, so the top-level underrun tests
       hold stream 3's writes
       into its sample FIFO from the testbench (a force on unpack's view of
       that FIFO's room) for about 90 and 400 radio cycles after its first
       zero. The underrun bound counts from cycles of the FIFO's read side,
       which the ports do not show, so the tests take the start of the hold
       as a and the release plus 64 cycles as b. The exact early-pulse case
       needs the inputs to be in the FIFO already, which the top-level tests
       assume for a pulse a few samples early in steady state. The early-pulse
       bound E is now stated from the ports (from the later of S0 and the
       gate of the cut frame's last input, with the refill rate), but the
       top-level tests still check the bound they were written for, and the
       interrupt tests still allow 256 packet cycles where the specification
       now gives 9.
   * - Short underrun on a spare engine at the ports
     - ``test_alignment.test_short_underrun_spare_engine`` searches for the
       shortest hold of stream 0 that gives a last-guard zero with two 3/2
       streams and requires fewer than L zeros. It also passed on the RTL
       before short skips were limited, because no skip past the debt came
       up at the ports. The rule is shown to matter by
       ``test_bby_align_src.test_short_debt_spare_engine``, which fails with
       the old rule on a copy of the RTL.
   * - Payload protection at the ports
     - The top-level tests check ECC_LOG's row and bank group only as not
       reserved, because the cell a message gets is not seen at the ports
       (the cell manager's bench checks them exactly). The log's window
       around a clearing write, the 1 to 3 cycles after an arming write in
       which a frame may or may not take the injection, and an ECC_ZEROED
       count that waits for the next run of its stream are not tested at
       the top level.
   * - Coverage of the skipped top-level lines
     - ``--all-top`` was run on the RTL of release 1.3, and none of the 35
       skipped lines that pass under Verilator adds a line, branch or cover
       point. The four lines that force unpack's view of a FIFO's room (three
       ``test_alignment`` lines and the ``test_switch`` line with the
       underrun at a switch) fail on the coverage model before their
       underruns, because the force has no effect under Verilator, so the
       underruns themselves are measured only by the align unit runs.

   * - Kept window boundary at the top level
     - A boundary kept past a frame distance of 32,768 is tested in the
       window's bench (``test_bby_window.boundary_expires``) and the model's
       tests, not at the top level, because 32,768 frames of the shortest
       allowed period (1,024 cycles) are about 33.5 million radio cycles, far
       more than a simulation run.
   * - Take window at an underrun
     - The model takes a delayed switch no earlier than the observed write
       of the flagged word into the sample FIFO plus the crossing, M + 1
       cycles and the 16 cycles to the output buffer, and no later than the
       end of the underrun's last-guard span from the underrun bound.
       ``test_switch.test_switch_underrun`` holds SWITCH_DONE to that window
       and the 64-cycle bound after it. The late end rests on the underrun
       bound, which carries 160 cycles of slack, so a take late by less than
       that is not caught at the top level. The aligner's bench checks the
       take at the landing exactly
       (``test_bby_align.test_switch_waits_for_flagged_block``).
   * - Decision bound and the phase
     - The model bounds a playout decision from above by the resampler's
       need as the specification gives it, ceil((X x L + D) / M), which
       leaves out the phase. A phase takes every output φ interpolated
       samples later, so the real need comes no earlier and the bound is
       conservative, but it is not exact for φ > 0.
   * - Switch cases left to the register bench
     - A stop after a missed arm frame with a switch armed, a register write
       in the cycle of a take and a stop in the cycle of a take are tested in
       the register block's bench only (``test_bby_csr_switch``), not at the
       top level. The early pulse at frame S in ``test_switch_early_pulse``
       sent no last-guard zero, so its bound was met with nothing to spare.

   * - Freeing time of a dropped entry
     - The model does not know how long a dropped entry's place takes to
       free, so it assumes 64 cycles and warns wherever a full table or a
       fragment might meet a place still being freed. Every test counts such
       a warning as a fault, so none of them reaches that case, and the
       eviction that passes over the earliest entry (Banbury-JB interface
       specification, section Reassembly table) is tested only in the
       reassembly unit's bench (``test_bby_reassembly.drop_burst_keeps_every_cell``).
   * - Reuse of a fragment's tail cell at the ports
     - ``test_reassembly_load.test_tail_cell_reuse`` joins 8,192 one-cell
       fragments, which writes a byte count of 1 into every link, before it
       sends single-cell messages, so a message's last cell is almost
       certainly a former fragment tail. The cell a message gets is not seen
       at the ports, so the reuse itself is not confirmed there. The unpack
       bench gives the last cell stale counts of 0, 1, 3, 64 and 127
       (``test_bby_unpack.stale_last_count``).
   * - Short fragments in the tests
     - The top-level reassembly tests check from each schedule, before it is
       sent, that every stream keeps to the rule under Short fragments. The
       check counts entries that the table will drop by timeout, stop or the
       stale rule as played, which is the stricter reading. One-byte
       fragments are played on 30.72 Msps streams only.
   * - Zero-filled samples with reassembly
     - Zero-filled samples are compared exactly only in
       ``test_reassembly.test_fragment_loss``. The other reassembly tests read
       them after the last frame and compare them with the model's range,
       as the ECC tests do.
   * - Performance point with fragments
     - The performance point (``test_perf``) runs with unfragmented messages
       only. It was not run with every message in four fragments, so peak
       occupancy and discards at line rate with reassembly are not measured.
       One-cell fragments at line rate on both ports are run by
       ``test_reassembly_load.test_one_cell_line_rate`` (no frame dropped for
       lack of a cell, 80 messages on time).
   * - Gate guard with reassembly
     - No top-level test places a reassembled message's completion at the
       edge of the gate guard G. ``test_reassembly_load.test_interleaved_completion``
       completes 16 messages of 32 fragments together about 460 radio cycles
       ahead of their gates, and the budget of the added latency is argued
       from its parts in the design description (section Fragment
       reassembly).
   * - Reassembly model
     - The Murphi model of the table (``make model``) frees a dropped place
       before it takes a new message and keeps a complete entry until its
       joins land, where the design has two blocks per place and takes a
       complete entry out at once. It names chains by their place in the
       table, not by cells, and has no liveness property, because rumur's
       proof of one did not finish.

   * - Writes around the period resend
     - ``test_period_resend`` samples two radio clock phases for each packet
       cycle of the sweep. A FRAME_PERIOD write that meets the resend is
       seen at the ports only through the assertions of the register block
       (``a_request_value_held``, ``a_write_checked_clear``), because the
       resend carries the new value either way.
   * - Run acknowledge from a flop
     - A decode glitch does not show in a simulation without delays, so the
       aligner's stop-sequence test passes on the old decode too. That every
       level into a synchronizer leaves a flop rests on reading the RTL
       (Banbury-JB crossing notes, section Sources of the crossings) and on
       ``a_ack_register``.
   * - Shared prefetch queues in the proof
     - The free-list proof covers the borrowed second and last cells and the
       refusal rule, but reads the refill's target queue from the design and
       says nothing about a borrowed offer staying stable while a port
       waits, which only a simulation assertion checks.
   * - Random initial state of the register bench
     - Run alone as the first test with ``--random-init`` and seed 2,
       ``test_radio_reset`` and ``test_timebase_write_meets_resend`` fail in
       the bench's start-up check, which reads ``pready_o`` on the first edge
       before the asynchronous reset has taken effect. The whole bench line
       passes, because its first test passes on seed 1.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Output buffer margin
     - The output buffer of 32 samples covers L - 1 + 7 + 8 engine cycles +
       8 gain cycles + 2 for every allowed ratio. At one output per cycle
       (8/1 from 61.44 Msps) that is 7 + 7 + 16 + 2 = 32, so no sample is
       left to spare, and a deeper engine or gain pipeline needs a deeper
       buffer. The phase of sub-sample timing advance adds no engine cycle
       for this reason.
   * - Resampler area
     - The pipelined resampler takes 223,102 cells in ``make synth``, the
       largest unit, mostly in registered partial products. The phase shift
       added about 3% to it at the unit level.
   * - Registered pop choice
     - The cell manager prepares its free-list pop choice a cycle ahead in
       three registers that repeat what the list flags say. Their agreement
       is checked by assertions in simulation. The free-list proof passes
       without knowing the relation, so it is not proved.
   * - Synthesis spread
     - Synthesis of the same RTL is repeatable, but a change in one unit
       moves the slack of untouched paths elsewhere by up to about 200 ps,
       so a path that passes with little margin can fail after an unrelated
       change. The corrections to release 1.0 met this three times on paths
       in units they had not touched (the parser's packing register, the
       chain return arbiter and unpack's step limit), each mended in the RTL
       (see the synthesis notes in ``syn/README.rst``). For release 1.3 every
       path that failed in a build of release 1.2 was registered where it
       crosses a unit border or lay within the spread, and two more builds
       still failed on other paths (playout into unpack, and the register
       block's frame distance), which were registered in turn. Release 1.4
       needed eleven more such corrections, listed in the synthesis notes,
       beside the re-pipelining of the reassembly unit, on the way to a build that
       meets (+70.6 ps at worst). That margin is still inside the spread, so
       a later change can again move an untouched path past the limit.
   * - Shared FIFO storage
     - ``bby_fifo`` does not reset its storage, so a queue's head output is
       unknown in four-state simulation until the first push, also where
       the old queues reset it. Every user reads the head only with its
       valid, and the reset check of the netlist passes.
   * - Unread outputs of the playout result stage
     - ``decision_o`` and ``response_stream_o`` of ``bby_playout_result``
       feed only the checks in ``bby_playout``, so synthesis leaves them
       without a load.
   * - Short skips while one stream runs dry
     - A short skip is taken only after eight cycles in a row with a grant.
       In the aligner bench's full-load underrun tests the new rule moved
       the skip counts by one and the last-guard zeros of the 400-cycle case
       from 204 to 210, all within the bounds of the specification. The
       likely cause, not shown, is that the dry stream's own slots stay idle,
       so the engine does not count as full while it waits for input.
   * - Link and descriptor RAMs
     - Only the payload banks carry the SECDED code. A flip in the link RAM
       or the descriptor RAM is not detected, as the specification states.
   * - Data of an uncorrectable word
     - The cell manager passes the stored data of an uncorrectable word on
       with its poison mark, and unpack replaces every sample the mark
       touches by zero. The specification does not state the data, and no
       test checks it.
   * - Injection outcome
     - INJECTED is set when the flipped write leaves the parser's encode
       stage for the cell manager, not when it is stored. A packet reset
       between the two would lose the write with the rest of the buffer.

   * - Budget after a take
     - The register block counts a stream at its largest rate for up to
       eight packet cycles after its switch is taken or cancelled, as the
       specification allows, so an enable or an arm checked in those cycles
       sees the larger load and can be refused.
   * - Arm write length
     - Every write of SWITCH with ARM set takes the longest access, eight
       wait states, because the window and budget checks run over them.
   * - Rate of very old frames
     - The window chooses a message's rate from the full 16-bit frame
       distance, while its air time clamps that distance to 2,047 frames. A
       message more than 2,047 frames old can therefore take a kept
       boundary's rate for its misplaced check while its air time is
       clamped. Such a message is late under either rate.
   * - Short fragments
     - Unpack reads one stream's cells one after another, so a reassembled
       message in short fragments gets few samples per read. With eight
       streams running a stream gets a cell every 44 packet cycles, so at
       122.88 Msps with 16-bit packing its fragments must carry at least 37
       sample bytes a cell on average (Banbury-JB interface specification,
       section Short fragments). Below that the FIFO can run dry and the
       aligner sends counted last-guard zeros. Raising the limit needs more
       reads in flight, a deeper read buffer in a RAM and a cell manager
       that takes them, which was not built. The limit was found by
       ``test_reassembly.test_fragment_packings`` and
       ``test_reassembly_load.test_interleaved_completion``, whose first
       stimulus broke it (one-byte and 12-byte fragments at 122.88 Msps) and
       was moved inside it, names kept.
   * - Stop length
     - Unpack returns the chains of a stopping stream's queued runs through
       a register of its own, one every two cycles, which adds up to 16
       packet cycles to a stop.
   * - Time of the arm checks
     - The register block's switch logic registers the packet-side time and
       the epoch on entry, so the arm checks see radio time one packet cycle
       earlier than before, well inside the 64 radio cycles an arm keeps
       from the window boundary.
   * - Eviction while places are freed
     - A place holds one entry being freed beside a live one. When the
       earliest live entry's place is still freeing an earlier entry, a later
       live entry is evicted instead, and with none left the new fragment is
       dropped alone. The specification states both, and they are seen only
       after a stop or a burst of drops.
   * - Last free cells after exhaustion
     - When the buffer has been empty and both ports ask for a cell in every
       cycle, single returned cells go mostly to port 0, because the refill
       breaks ties towards port 0 and a queue's owner wins its last cell. In
       the cell manager's bench that was 1,150 cells against 26. The
       specification allows it. A returned cell reaches a queue some cycles
       after FREE_CELLS counts it, and the specification gives no figure for
       that span.
   * - Crossing limits
     - Every path between the clocks is held to one receiving period, the
       quasi-static configuration paths too, which is stricter than they
       need. A crossing port that leaves a unit gives the sender 0.30 of the
       receiving period. Inputs of a unit laid out alone are taken to change
       right at its clock and outputs hold 0.02 of the period, which allows
       33.3 ps of clock skew between units on the packet clock and 40.7 ps on
       the radio clock. The layout verdict passes a crossing line of none,
       which a unit with crossing ports should never give.
   * - Clear length of a stop
     - The aligner's stop sequence clears for 16 radio cycles
       (``CLEAR_CYCLES``), which the specification does not state.
   * - File sizes
     - ``bby_align_stream.sv`` holds 674 lines that are neither blank nor
       comments, declarations and assertions included, after the timing
       corrections of this release added the search masks and the two-way
       debt step, and ``bby_csr.sv`` 636 after its write flags.
       ``bby_reassembly.sv`` holds 608. All three are past the aim of about
       600 lines of logic and were not split again. ``bby_unpack.sv`` was
       split into ``bby_unpack``, ``bby_unpack_engine`` and
       ``bby_unpack_pkg`` and holds 570.

Not built
---------

The uplink path and a single 100GbE port are later work and are not part of
this release.
