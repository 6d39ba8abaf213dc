Coverage
========

The simulator that runs the unit and top-level tests counts no line or branch
coverage, so we measure it with Verilator instead. Every testbench is run a
second time on a Verilator model with coverage counters, the counts of all runs
are merged, and the result is compared with the target. The target is 90% of
the lines and 90% of the branches of the RTL (``rtl/*.sv``) after the
exclusions listed below, and every cover point hit at least once. Testbench
files and the RAM macro models in ``rtl/macros/`` are not counted.

Running it
----------

The whole flow is ``make coverage``, which runs::

   python3 dv/coverage/run_coverage.py --build build/coverage --jobs N

It prints one line per model build and per run, a table of figures per RTL
file, a table per unit, the cover points, and a closing line with the line and
branch totals. The exit status is non-zero when a model does not build, a run
has a failing test or leaves no results or coverage file, an RTL file is
compiled by no run that finished, a total is below 90%, a cover point is never
hit, an entry of the exclusion list is malformed or matches nothing, or a
top-level line is not named in ``dv/coverage/top_runs.txt`` (see below). With
``--all-top`` it also fails when a skipped top-level line reaches a line,
branch or cover point that the measured runs miss. The figures are printed in
every case.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Option
     - Use
   * - ``--build DIR``
     - Build folder. Models go to ``DIR/models``, runs to ``DIR/runs``, the
       merged counts to ``DIR/merged.dat``, annotated sources to
       ``DIR/annotate`` and the figures to ``DIR/summary.json``.
   * - ``--jobs N``
     - Model builds and runs in parallel (default: the number of CPUs).
   * - ``--seed N``
     - Seed of every run (default 1, as in ``make test``).
   * - ``--only unit`` or ``--only top``
     - Unit runs or top-level runs alone.
   * - ``--unit NAME``
     - The runs of one unit folder alone. Repeatable.
   * - ``--random-init``
     - Start the lines that ask for it from random state (see below).
   * - ``--report-only``
     - Merge and report the coverage files of the last runs again.
   * - ``--all-top``
     - Measure the skipped top-level lines too, and check that they add
       nothing (see below). This gives figures of every line, and we run it
       after large changes to the tests or the RTL.

A partial run (``--only`` or ``--unit``) reports and checks only the files
that its models compile.

How a run is rebuilt
--------------------

Every line of ``dv/unit/*/run.args`` and ``dv/top/run.args`` is read with the
same options as ``dv/run_test.py``. The file lists are expanded (``-F`` paths
are relative to the list), and the toplevel, sources, parameters and defines
make up one model. Lines that share all four share the model. A model is
rebuilt only when its description changes or a source is newer than its
binary, and models are built largest first so that the top-level build does
not come last.

Models are built through cocotb's own Verilator runner (``cocotb_tools.runner``)
with cocotb's VPI library, and ``dv/coverage/verilator_run.py`` is the small
wrapper that drives it in a process of its own. The options on top of the
runner's are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Reason
   * - ``--coverage-line``
     - Statement blocks and the arms of ``if``, ``case`` and ``?:``.
   * - ``--coverage-user``
     - Cover properties and covergroups.
   * - ``--assert``
     - The concurrent assertions run as they do in ``make test``.
   * - ``--timing``
     - The SystemVerilog testbenches (``tb_align``, ``tb_radio``, ``tb_cdc``)
       use delays.
   * - ``--timescale 1ns/1ps``
     - Same time unit as the simulator runs.
   * - ``-Wno-fatal -Wno-lint -Wno-style``
     - Lint is ``make lint``'s job, so warnings do not stop a coverage build.

The model of ``bby_top`` is compiled at ``-O1`` (``OPT_FAST``), which built
it in 307 s against 542 s at the default ``-Os`` on one core, and the unit
models stay at ``-Os``, where ``-O1`` gained nothing. Every model takes
Verilator's run-time library from one shared object cache (ccache, which
``.ci/run`` installs), so the library is compiled once per run of the flow.
A line with ``--random-init`` starts from zero state under Verilator (see
Differences from the simulator runs), and where that makes it the same run
as another line (same model, test filter and seed) it is not run again. It
takes that run's results and is still listed and counted.

A run uses the line's test module, its test filter (exact test names, as in
``dv/run_test.py``), the seed and ``COCOTB_TRUST_INERTIAL_WRITES=1``, which
cocotb's runner sets for Verilator. It passes only when ``results.xml`` lists
at least one test and none failed, the simulator exits with 0, and a coverage
file was written. A test listed in ``dv/known_failures.txt`` is reported as an
expected failure and does not fail the flow, as in ``make test``.

Which top-level lines are measured
----------------------------------

Every unit line is measured. A top-level run on the coverage model takes 2 to
17 minutes, and the unit runs already reach nearly every line, branch and
cover point, so ``dv/coverage/top_runs.txt`` names every line of
``dv/top/run.args`` as ``measure`` or ``skip`` with a reason, for example::

   measure | test_scenarios test_block_rate_limit | reason

A line is named by its test module and test cases, followed by any
``--random-init``, ``--define``, ``--param`` or ``--sim-arg`` values it has.
Only ``test_block_rate_limit`` (about 10 s) is measured. Its messages hold
more samples than one zero run, so it reaches the clip of the remaining count
in the playout gate (``bby_playout_gate.sv``), which the playout unit bench
never does. It also reaches the clear of the residual count of the stream
ahead in ``bby_unpack_merge.sv``, which the unpack unit bench misses, and it
keeps ``bby_top.sv`` compiled, where the loop that offers an injection to the
named port only is counted. The other top-level lines
are skipped here, and ``make test`` still runs every one of them in the
simulator. A top-level line that the file does not name stops the flow, and
so does an entry that names no line or a line named twice, so a new test is
never left out without a written reason. The skipped lines are printed with
their reasons at the start of every run and listed under ``skipped`` in
``summary.json``.

How counts become figures
-------------------------

``verilator_coverage --write`` merges the coverage files of all runs into
``merged.dat``. Verilator gives each point a type (statement block, ``if``,
``elsif``, ``else``, ``case`` arm, ``?:`` arm) and the range of source lines
it covers. We count as follows:

* A line is a source line inside the range of any line or branch point. It is
  covered when one of those points was reached.
* A branch is one arm of an ``if``, ``case`` or ``?:``. The default arm of a
  ``case`` is a branch like the others.
* The instances of one source point are added up, so an arm that one
  testbench never reaches still counts when another testbench does. For
  example, the gain stage is instantiated by both ``tb_align`` and
  ``tb_radio``, and only ``tb_align`` saturates it.
* Cover points count in neither figure.

The per-unit table counts the files named after the unit (``bby_csr.sv`` and
``bby_csr_*.sv`` for ``bby_csr``) with the runs of that unit alone. Shared
files such as ``bby_pkg.sv`` and the synchronizers only appear in the
per-file table.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion per line as
``file pattern | selector | reason``. A selector is ``region TEXT`` (from a
line that starts with TEXT to its `` `endif``), ``function NAME...`` (the
bodies of the named functions) or ``line REGEX``. Anchors are used rather than
line numbers so that an entry survives edits, and an entry that matches
nothing stops the flow to avoid stale exclusions. Excluded lines and branches
are left out of both the hit count and the total.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Files
     - What
     - Reason
   * - ``rtl/*.sv``
     - The assertion section under `` `ifndef SYNTHESIS``
     - Helper counters and checks that are not built into the chip. A check
       that fails already stops the run.
   * - ``bby_src_pkg.sv``
     - Fourteen constant functions, ``gcd`` to ``output_table``
     - They fill the slot routing localparams during elaboration and never run
       in simulation. ``part_shift``, ``pair_code``, ``decode_pair`` and
       ``decode_ratio`` are called at run time and stay counted.
   * - ``bby_src_reduce.sv``
     - ``top_width``, ``largest_run`` and ``run_table``
     - Constant functions behind the word widths of the adder tree and the
       ``RUN_RATIOS`` table, elaboration only. ``run_first`` and ``run_last``
       also bound loops at run time and stay counted.
   * - ``bby_csr_enable_check.sv``
     - ``coprime_table``
     - Constant function behind ``COPRIME``, elaboration only.
   * - ``bby_align_credit.sv``
     - ``due_table``
     - Constant function behind ``DUE_TABLE``, the strobes due within the
       grant latency, elaboration only.
   * - ``bby_csr.sv``
     - ``default`` arm of the global register read
     - The word index has 4 bits, and since ``ECC_STATUS`` took index 15
       every one of its 16 values has an arm of its own.
   * - ``bby_playout.sv``
     - ``default`` arm of the stream state case
     - The 3-bit state holds five legal values and no transition writes
       another, so the arm is only reached from a corrupted state.

Differences from the simulator runs
-----------------------------------

Random initial state
   Lines with ``--random-init`` start from Verilator's zero state, and the
   run prints a note. Verilator fills every variable from one seed, the
   toplevel's inputs included, and its concurrent assertions evaluate
   ``disable iff (!rst_ni)`` on the sampled value. At time zero the reset
   would therefore look released, and an assertion would fire on random state
   before the test drives reset. This is a limit of the coverage flow, not of
   the design, and ``make test`` runs these lines from random state.

Simulator options
   ``--sim-arg`` values belong to the simulator of ``make test`` and are not
   carried over. The run goes ahead from zero state and prints them in a note.
   No line uses it at present, because ``--random-init MODULE`` asks for random
   state without naming a tool.

Forces from the testbench
   The top-level underrun tests of ``test_alignment`` hold a stream's FIFO
   writes by forcing ``u_unpack.fifo_free_i`` to 0 through cocotb. The
   Verilator model keeps the driven value, and the test stops at its own
   check that the force had no effect. Marking that port forceable in the
   coverage build would be needed before these lines can be measured.

Functions that return from a branch
   Verilator 5.052 counts no ``if`` or ``case`` arm whose body is a
   ``return`` inside a function, even when the tests reach it. Three
   functions are written that way: ``decode_region`` in ``bby_csr.sv``,
   ``step_words`` in ``bby_unpack.sv`` and ``sample_piece`` in
   ``bby_src_multiply.sv``. We keep
   them in the figures as uncovered rather than exclude real logic. For
   example, the top-piece arm of ``sample_piece`` runs for every sample and
   still shows no count.

Measured figures
----------------

The figures below come from ``make coverage`` with two jobs, within ``make ci``
held to two cores, on the RTL of release 1.3, which adds sub-sample timing
advance: 24 unit runs and the one measured top-level run on 16 models. Every
run passes under Verilator, and all 94 cover points are hit. The stage took
12 minutes while the other six cores ran the gate-level test and
``--all-top``.

.. list-table::
   :header-rows: 1
   :widths: 25 15 30 30

   * - Unit
     - Runs
     - Lines
     - Branches
   * - ``bby_align``
     - 2 of 2
     - 707 of 707 (100.0%)
     - 218 of 220 (99.1%)
   * - ``bby_cdc``
     - 1 of 1
     - 133 of 133 (100.0%)
     - 53 of 53 (100.0%)
   * - ``bby_cellmgr``
     - 2 of 2
     - 290 of 290 (100.0%)
     - 90 of 90 (100.0%)
   * - ``bby_csr``
     - 2 of 2
     - 1,032 of 1,051 (98.2%)
     - 316 of 326 (96.9%)
   * - ``bby_ecc``
     - 2 of 2
     - 26 of 26 (100.0%)
     - 4 of 4 (100.0%)
   * - ``bby_playout``
     - 2 of 2
     - 333 of 335 (99.4%)
     - 124 of 125 (99.2%)
   * - ``bby_ram_sp``
     - 3 of 3
     - 19 of 19 (100.0%)
     - 7 of 8 (87.5%)
   * - ``bby_reorder``
     - 2 of 2
     - 200 of 200 (100.0%)
     - 75 of 75 (100.0%)
   * - ``bby_rx_parse``
     - 2 of 2
     - 461 of 461 (100.0%)
     - 198 of 199 (99.5%)
   * - ``bby_src``
     - 2 of 2
     - 423 of 424 (99.8%)
     - 92 of 93 (98.9%)
   * - ``bby_unpack``
     - 2 of 2
     - 521 of 525 (99.2%)
     - 162 of 166 (97.6%)
   * - ``bby_window``
     - 2 of 2
     - 237 of 237 (100.0%)
     - 80 of 80 (100.0%)
   * - ``bby_top`` (``test_block_rate_limit``)
     - 1 of 1
     - 3,786 of 4,589 (82.5%)
     - 978 of 1,502 (65.1%)
   * - All runs merged
     - 25
     - 4,564 of 4,589 (99.5%)
     - 1,482 of 1,502 (98.7%)

The total counts every RTL file over all 25 runs, the top-level run
(``test_block_rate_limit``) included. ``bby_top.sv`` has four counted lines,
the loop that offers an injection to its port. The ``bby_ecc`` row holds the
decoder alone, because the encoder is compiled by the cellmgr and rx_parse
runs and not by the decoder's own. Every file of payload protection is covered
in full: ``bby_ecc_encode.sv``, ``bby_ecc_decode.sv``,
``bby_rx_parse_inject.sv``, ``bby_csr_ecc.sv`` and ``bby_unpack_carry.sv``.

Every top-level line but ``test_block_rate_limit`` is skipped. We ran the
check of the skipped lines on the RTL of release 1.3
(``run_coverage.py --all-top`` with four jobs, 74 minutes for 64 runs on a
loaded machine). Of the 39 skipped lines, 35 passed on the coverage model and
none of them reached a line, branch or cover point that the 25 measured runs
missed. The other four fail there: the three ``test_alignment`` lines that
hold a stream's FIFO writes and the ``test_switch`` line with the underrun at
a switch, because the force on unpack's view of a FIFO's room has no effect
under Verilator (Differences from the simulator runs). What they reached
before failing adds nothing either, but their underruns were not measured.
The measured runs reach 4,576 line points, 1,490 branch points and 94 cover
points, and all 64 runs together reach the same.

Files short of the target
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 34 30

   * - File
     - Figure
     - Uncovered
     - Test that would cover it
   * - ``bby_ram_sp.sv``
     - branches 87.5%
     - The single-row case of the address split (``ROWS`` of 1). Every RAM of
       the design and of the unit test has two rows or more.
     - A ``bby_ram_sp`` line with ``DEPTH=256``, ``WIDTH=128`` and the
       256 x 128 macro.
   * - ``bby_src_multiply.sv``
     - branches 50.0%
     - The top-piece arm of ``sample_piece``, which ends in ``return`` and is
       not counted (see above).
     - None needed, the arm runs for every sample.

Smaller gaps in files above the target are the clamping of the frame distance
in ``bby_airtime.sv`` (a frame number more than 2047 frames ahead of the epoch
or 2048 behind it), the mark payment of more than one sample on a flush end in
``bby_align_stream.sv``, the beat counter limit in ``bby_rx_parse.sv`` (a frame
longer than 2047 beats, about 16 KB), the misaligned address and most register
regions of ``decode_region`` in ``bby_csr.sv`` (the counting limit above), and
``step_words`` in ``bby_unpack.sv`` (counting limit only).
