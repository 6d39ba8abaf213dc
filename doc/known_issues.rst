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
     - The whole design synthesizes to 563,332 cells and 317,116 um2 with
       macros and meets both clocks at the slow corner, with +49.5 ps on
       ``clk_pkt`` (second parser, ``cell_data_q``) and +0.8 ps on
       ``clk_radio`` (``u_align``, ``found_pay_q``). The aligner did not
       change for this release and had +68.1 ps in a synthesis of almost
       the same RTL, so a change elsewhere can take that margin away (see
       Synthesis spread below).
   * - Layout (``make pnr``)
     - Every unit routes with no unrouted net and no router DRC violation,
       meets setup and hold at the slow and fast corners (worst slow-corner
       setup +143.1 ps and worst fast-corner hold +9.3 ps, both in
       ``bby_cellmgr``), and is proved equal to its RTL in 31 checks. Paths
       between units are checked by layout only against the port budgets,
       and by full-size synthesis. Only the first parser instance is laid
       out. ``bby_csr`` and ``bby_src`` were laid out again alone after the
       rule that keeps drivers of unread submodule ports was widened, and
       the other nine units come from the full run before it, which does
       not apply that rule to them.
   * - CI time
     - ``.ci/run`` on a clean clone held to two cores passed in 56.5 minutes
       for release 1.1, inside the aim of one hour but with little to spare.
       Two gate-level simulations ran on the other cores at the time, and no
       run on a quiet machine was made. Release 1.0 took 31 minutes. The
       ``test_alignment`` lines and the aligner bench are the longest parts
       of the test, coverage and mutant steps. The mutant step runs every
       unit's tests once on the unchanged tree before its rows, which
       ``make test`` has just done on the same tree, so that baseline is the
       first place to save time when CI grows.
   * - Gate-level top-level test
     - The gate-level test (``make gate-test``, ``test_bring_up`` at a frame
       period of 1,344 radio cycles) passed on the netlist of release 1.1 in
       81 minutes with four threads. A first run with two threads, beside
       layout and CI, had gone over its budget of 90 minutes. The full
       13,440-cycle frame of ``make test`` was not run on the netlist. Only
       the synthesized netlist is simulated, not the routed netlists.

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
     - The specification gives no latency from an event to ``irq_o`` (the
       tests allow 256 cycles), none from an enable to the radio side (the
       arm-missed test assumes at least two radio cycles), and no cells per
       message, so NO_CELL counts and HIGH_WATER are checked by relation
       only. HIGH_WATER follows the cell count two cycles late.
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
     - Waived: the specification leaves STATUS.UPDATE open for an update
       that a radio reset drops.

   * - Aligner recovery at the ports
     - No traffic at the ports makes one stream's FIFO run dry while both
       clocks run, so the top-level underrun tests hold stream 3's writes
       into its sample FIFO from the testbench (a force on unpack's view of
       that FIFO's room) for about 90 and 400 radio cycles after its first
       zero. The underrun bound counts from cycles of the FIFO's read side,
       which the ports do not show, so the tests take the start of the hold
       as a and the release plus 64 cycles as b. The exact early-pulse case
       needs the inputs to be in the FIFO already, which the top-level tests
       assume for a pulse a few samples early in steady state.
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
   * - Coverage of the new top-level lines
     - The coverage flow skips the ``test_alignment`` and ``test_ecc`` lines,
       each with its reason, and ``--all-top`` was not run again to confirm
       that together they add no line, branch or cover point (the two
       ``test_ecc`` lines were checked alone). Under Verilator the force on
       unpack's view of a FIFO's room has no effect, so the three top-level
       underrun tests fail there before any underrun and were not measured.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Output buffer margin
     - The output buffer of 32 samples covers L - 1 + 7 + 8 engine cycles +
       8 gain cycles + 2 for every allowed ratio, with one sample to spare at
       L = 8. A deeper engine or gain pipeline needs a deeper buffer.
   * - Resampler area
     - The pipelined resampler takes 211,812 cells in ``make synth``, the
       largest unit, mostly in registered partial products.
   * - Resampler room check
     - The scheduler decides a stream's room for L more outputs a cycle ahead,
       with that cycle's L, so L must not change while the stream has outputs
       outstanding. The aligner changes a stream's ratio only while it clears
       the stream, and an assertion (``a_room``) checks the registered room
       against the count in every simulation.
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
       (see the synthesis notes in ``syn/README.rst``).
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

Not built
---------

The uplink path, a single 100GbE port, hitless switching of ratio and
coefficients, sub-sample timing advance and reassembly of fragmented
messages are later work and are not part of this release.
