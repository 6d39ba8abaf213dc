Known issues
============

Every test in ``make test`` passes, so no test is listed as a known failure
in ``dv/known_failures.txt``. This page lists what is weak, unmet or not yet
built, one line and a reason each.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Full-size synthesis (``make synth``)
     - The whole design synthesizes to 547,179 cells and 314,269 um2 with macros.
       The worst setup slack is -33.0 ps on ``clk_pkt`` (one group in
       ``bby_cellmgr``, the free lists' empty flags into the link RAM address)
       and -113.9 ps on ``clk_radio``, with 37 failing endpoints. Every
       radio-side failure runs from the aligner's cadence registers into the
       resampler's scheduler and engine, through the credit check, the
       arbitration and the selection of the granted stream's setup. Two rounds
       of pipelining brought the design from -152.9 and -280.4 ps with 1,289
       endpoints to these figures, and the miss is listed here after those two
       attempts. A register on the setup at the resampler's border alone did
       not help in one trial, because the depth is in the scheduler, so the
       fix is a scheduler whose eligibility is registered a cycle ahead. A
       build at higher effort aimed at speed met ``clk_radio`` (+10.4 ps) but
       left ``clk_pkt`` at -143.7 ps.
   * - Layout (``make pnr``)
     - Every unit routes with no unrouted net and no router DRC violation, and
       meets setup and hold at the slow and fast corners (worst slow-corner
       setup +87.9 ps in ``bby_window``, worst fast-corner hold +7.5 ps in
       ``bby_cellmgr``). Paths between units are checked only against the port
       budgets, so the aligner-to-resampler paths that fail in synthesis are
       not signed off by layout. Only the first parser instance is laid
       out.
   * - Equivalence of routed netlists
     - Every routed unit except ``bby_src`` is proved equal to its RTL,
       ``bby_csr`` one submodule at a time. ``bby_src`` has 11 of its 15
       checks proved. The equivalence checker refused three because the
       routed netlist, written with its hierarchy kept, has nets without a
       driver where ``bby_src_engine`` and ``bby_src_multiply`` feed the two
       ``bby_src_reduce`` instances, and the second instance, written as a
       module of its own, was not checked. Two other layout settings gave the
       same. This is a failure of the sign-off and is unresolved.
   * - Gate-level top-level test and reset check from X
     - The synthesized netlist leaves reset with every control output known
       (``make reset-check``). The top-level test on the synthesized netlist
       (``make gate-test``, ``test_bring_up``) did not finish within its
       55-minute budget. ``test_bring_up`` runs a frame period of 13,440 radio
       cycles and plans its arrivals from it, and a shorter frame needs a
       period parameter in the test. This is a failure of the sign-off.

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
       ``bby_csr``, ``bby_csr_enable_check`` and ``bby_unpack`` uncounted.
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

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State and reason
   * - Aligner recovery
     - After an early pulse or a strobe that found the buffer empty, the
       aligner asks the resampler for a skip even when fewer than L samples
       are owed, and a skip request does not count blocks already granted and
       still in the engine or gain pipeline. The samples of such a skip
       beyond the debt go out as zeros in place of data. Each is flagged and
       counted as a last-guard zero, and alignment stays exact. The first
       cause is needed for a stream to catch up on a full engine, and the
       second needs a grant notice from the resampler to the aligner.
   * - Output buffer margin
     - The output buffer of 32 samples covers L - 1 + 7 + 8 engine cycles +
       8 gain cycles + 2 for every allowed ratio, with one sample to spare at
       L = 8. A deeper engine or gain pipeline needs a deeper buffer.
   * - Resampler area
     - The pipelined resampler takes about 213,000 cells, 37% more than the
       single-stage engine, mostly in registered partial products.
   * - Repeated logic
     - The link-write queue (``bby_cellmgr_link``) repeats the pointer and
       level logic of ``bby_cellmgr_fifo``, because it also keeps a valid bit
       per entry for its lookup by cell. The two could share one FIFO core.
   * - Synthesis spread
     - Synthesis of the same RTL is repeatable, but a change in one unit
       moves the slack of untouched paths elsewhere by up to about 200 ps,
       so a path that passes with little margin can fail after an unrelated
       change.

Not built
---------

The uplink path, a single 100GbE port, hitless switching of ratio and
coefficients, sub-sample timing advance, reassembly of fragmented messages
and SECDED on the payload buffer are later work and are not part of this
release.
