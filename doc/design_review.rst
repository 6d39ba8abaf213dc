Design review
=============

Before design work the plan was worked through case by case to break it,
and only faults shown with a concrete failing case were kept. Each row gives
the failing case, its severity, what was changed, and the test or run that
checks it at this release. Tests are named as module and test and run in
``make test``, and any other run names its make target. Rows S1 to S6 were
found on the revised plan.

Plan
----

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With one free cell X, a pop reads link[X] while a chain return writes link[X], so cells are handed out twice. At bring-up a splice onto the reset tail (cell 0) links a dropped frame into a live chain.
     - Data corruption
     - Splices write only a tail's link, a one-cell list pops without a link read, a splice onto an empty list only sets head and tail. Two free lists keep pops at 0.25 per cycle.
     - ``test_bby_cellmgr.exhaustion_and_recovery`` (pop and splice on a one-cell list in one cycle), ``test_bby_cellmgr.first_splice_after_reset``, pipeline model (``make model``)
   * - 2
     - One sequence number on both ports two cycles apart passes the duplicate check twice, the second overwrites the first and 23 cells leak. A flush one cycle after an insert misses the insert.
     - Data corruption, leak
     - Inserts and decisions share one read-modify-write pipeline with per-stream serialization, so the second copy sees the slot taken and a stopping decision sees the insert.
     - ``test_bby_reorder.copies_two_cycles_apart``, ``test_bby_reorder.stop_right_after_insert``, ``test_bby_window.copies_on_both_ports``, pipeline model (``make model``)
   * - 3
     - A stream disabled to change coefficients keeps its queue, context, cells and samples, and after re-enable about 1,300 stale samples shift every frame. A configuration write right after disable changes M under a running cadence.
     - Data corruption, leak
     - Stop sequence through playout, unpack, reorder and the radio side with an acknowledge and a stopped status. Writes and enables are refused until stopped. The radio side captures its configuration at enable.
     - ``test_bby_playout.stop_sequence``, ``test_bby_unpack.drop_mid_message``, ``test_bby_align.test_run_fall_and_packet_reset``, ``test_bby_csr.test_refused_writes``, ``test_scenarios.test_reconfigure_running`` (one stream stopped mid-frame, reconfigured and re-enabled while two others run bit-exact, free cells back to 8,192)
   * - 4
     - A radio reset alone moves a FIFO read pointer by several Gray bits at once, and a packet reset alone lets the radio side read garbage with valid high. A short reset pulse can be missed.
     - Data corruption, hang
     - Each domain sees the peer's reset through a synchronizer, blocks the crossing and clears its own side synchronously. Valid strobes drop. Enables are refused with a busy status until every stream has stopped.
     - ``test_bby_cdc.test_resets_mid_traffic``, ``test_top.test_resets``
   * - 5
     - A pulse 8 cycles early leaves the previous frame's last samples ahead of sample 0, so every later frame is late. A frame number load of 500 while frame 100 plays makes playout zero-fill 399 frames.
     - Missed target, hang
     - Start-of-frame tag from unpack to the aligner and a check at every frame. Period and frame number load are applied at a pulse and refused while any stream runs.
     - ``test_bby_align.test_early_and_late_pulse``, ``test_scenarios.test_early_and_late_pulse`` (top level, exact alignment from the next frame), ``test_bby_csr.test_refused_writes`` (period and frame load refused while a stream runs)
   * - 6
     - Four streams at 4/1 from 122.88 Msps fill the engine and a three-block output buffer underflows every round.
     - Data corruption
     - Output buffer of 32 samples per stream, which covers L - 1 + 7 + engine and gain latency + 2 for every allowed ratio.
     - ``test_scenarios.test_four_streams_4_1`` (the four 4/1 streams of the finding, bit-exact), ``test_scenarios.test_eight_streams_3_2``, ``test_bby_src.test_full_load``, ``test_bby_align_src.test_early_pulse_full_engine``
   * - 7
     - Playout revisits a stream before its previous decision retires and releases or discards one message twice.
     - Data corruption
     - At most one decision in flight per stream, and reorder takes no second operation for a stream with one in flight.
     - ``test_bby_reorder.decide_meets_its_stream_again``, ``test_bby_playout.eight_streams_random`` with the one-decide-in-flight assertion
   * - 8
     - Gain applied after the resampler's own rounding gives an error of 1.24 LSB, and saturating before the gain clips wrongly.
     - Missed target
     - The resampler leaves exact sums. The aligner multiplies by the gain, rounds once and saturates once.
     - ``test_bby_align.test_rounding``, ``test_bby_align.test_saturation``, ``test_top.test_nr_waveform``
   * - 9
     - A saturation count stepping by up to L per cycle crosses as Gray code and can add about 2^w to a counter.
     - Counter corruption
     - Saturation is counted in the aligner as samples are strobed, so every crossed count steps by at most one per cycle.
     - ``test_bby_cdc.test_events_and_run``, ``test_bby_align.test_saturation``
   * - 10
     - ASAP7 has no macro of the buffer's shapes, and packing link entries into wider words needs read-modify-write.
     - Missed target (layout)
     - The RAM wrapper tiles fakeram7_2048x39 and fakeram_256x128 with a registered tile multiplexer, one link entry per row.
     - ``test_bby_ram_sp.every_tile`` on all three shapes, ``make elab``
   * - 11
     - A zero run or BFP message leaves 1 to 3 samples that do not fill a FIFO word, so a stream slips by up to 3 samples per command.
     - Data corruption
     - Unpack keeps a residual of 0 to 3 samples per stream across messages, zero runs and frames.
     - ``test_bby_unpack.zero_runs_no_slip``, ``test_bby_unpack.bfp_straddling``
   * - 12
     - A message classed on time just before the late limit reaches its slot after playout has already zero-filled its positions.
     - Missed target
     - Positions are decided only after their gate, the late limit plus G = 128 cycles, which covers the path and the time-view skew.
     - ``test_bby_playout.single_stream_gate``, ``test_bby_playout.decision_time``, message model and its counterexample with G too small (``make -C model counterexamples``)
   * - 13
     - One coefficient set serves a 3/2 and a 3/1 stream whose filter delays differ by about 10 samples.
     - Missed target
     - The delay drop K is a per-stream register.
     - ``test_bby_align.test_delay_drop``
   * - 14
     - The budgets used 1,472-byte payloads, but eCPRI leaves 1,476 bytes, 369 samples in 24 cells.
     - Minor
     - Budgets recomputed, about 420 KB at the performance point.
     - None for the arithmetic (Banbury-JB design, section Budgets). ``test_perf.test_line_rate`` measures the buffer's peak occupancy at the performance point
   * - 15
     - After a re-anchor only 31 slots lie ahead, too few for short messages at a 100 us early limit.
     - Minor
     - Anchoring moved to s - 27 (S5) and the bound on message length stated in the specification.
     - ``test_bby_reorder.anchoring_and_window_edges``
   * - 16
     - Masked reduction trees and slot routing for every (L, M) could exceed the multipliers' own area.
     - Minor (area)
     - The structure was chosen with a synthesized figure of the resampler alone.
     - Full-size synthesis (``make synth``), which gives the resampler's area (Known issues, section Design weaknesses)

Revised plan
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Timing advance moved air time but not the output, so with TA = 30 us a message 26 us ahead of air time was on time while its strobe had already passed, and streams with different TA left on the same cycle.
     - Missed target
     - Output sample 0 of frame f leaves TA + D_align after the pulse, per stream. An enable is refused when the late limit is below 2,048 cycles or TA + D_align is not below P.
     - ``test_bby_align.test_cadence`` (strobe cycles for several TA), ``test_bby_csr.test_enable_checks`` (late limit and TA rules), ``test_top.test_streams``
   * - S2
     - At full engine load a stream that owes dropped samples never catches up and sends zeros until stopped.
     - Hang (data)
     - While a stream owes at least L drops, the resampler moves M inputs through its history without an engine cycle.
     - ``test_bby_align_src.test_early_pulse_full_engine`` (eight 3/2 streams, pulse 800 cycles early), ``test_bby_align.test_last_guard_full_load``
   * - S3
     - One domain's reset asynchronously cleared flops that feed running logic in the other domain.
     - Data corruption
     - The peer's reset is synchronized, access is blocked first and the surviving side is cleared on its own clock.
     - ``test_bby_cdc.test_resets_mid_traffic``, ``test_top.test_resets``
   * - S4
     - An enable that reaches the radio side after the arm frame's pulse hangs the stream for 65,536 frames and fills the buffer.
     - Hang
     - An enable is refused unless the arm frame is 2 to 32,767 frames ahead. If the radio side still finds the pulse passed, the stream is stopped with an arm-missed status and interrupt.
     - ``test_bby_csr.test_enable_checks`` (arm frame 1, 2, 3, 32,767 and 32,768 ahead), ``test_bby_csr.test_arm_missed``, ``test_bby_align.test_arm_missed``
   * - S5
     - Anchoring at s - 32 leaves 31 slots ahead, but the performance point needs about 34.
     - Missed target
     - Anchor at s - 27, which leaves 27 behind and 36 ahead.
     - ``test_bby_reorder.anchoring_and_window_edges``
   * - S6
     - A duplicate's class depended on FIFO fill and could be counted as on time.
     - Counter error
     - Time is judged before sequence, and a position is decided only after its gate. A copy that arrives before the release sees its slot taken, and one that arrives after it is late, whatever the queues hold.
     - ``test_bby_window.outside_and_slot_reuse``, ``test_bby_reorder.duplicate_after_slot_reuse``, message model (``make model``)

Plan after release 1.0
----------------------

The corrections to release 1.0 and SECDED on the payload buffer were reviewed
the same way before their RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Eight streams at 3/2 from 122.88 Msps fill the engine and stream 3 underruns for 90 cycles. If every granted output counts as cover, the debt (at most 5) stays below the 6 outputs in flight, no skip is asked for, every block is dropped whole to pay the debt and every later strobe is a last-guard zero.
     - Data loss, permanent
     - The resampler sends a notice on every grant of a block or a skip. Granted outputs count as cover only after the strobes due within the 16 cycles from grant to buffer are taken off. A strobe that finds the buffer empty asks for one skip, a skip is taken only for a block that has waited for the engine, and a granted block comes between two skips for less than a block of debt. A skip for less than a block of debt is taken only on a full engine (a grant or a skip on each of the last eight cycles), so no skip goes past the debt where the engine has idle cycles.
     - ``test_bby_align_src.test_underrun_full_engine_3_2_short`` and ``_long`` (stream 3 withheld for 90 and 400 cycles on a full engine), ``test_bby_align_src.test_underrun_four_streams_4_1_short`` and ``_long``, ``test_bby_align_src.test_underrun_alone``, ``test_bby_align_src.test_short_debt_spare_engine`` (two 3/2 streams, last-guard zeros equal to the debt, fails with the old rule), ``test_bby_src.test_short_skip``, ``test_alignment.test_underrun_eight_streams_3_2`` and ``test_underrun_four_streams_4_1`` (stream 3's FIFO writes held with both clocks running, recovery within the bound, the other streams bit-exact), ``test_alignment.test_short_underrun_spare_engine``, ``test_alignment.test_early_pulse_eight_streams_3_2`` and ``test_early_pulse_four_streams_4_1`` (early pulse on a full engine, recovery within the bound, then bit-exact)
   * - 18
     - Moving the link RAM port onto the shared round-robin lets a dropped chain's splice overtake a queued link write near exhaustion, so a pop follows a stale link and cells are handed out twice. It also removes the priority of dropped chains and the read turn that the queue and read bounds rest on.
     - Data corruption
     - The shared arbiter serves only the round-robins. The link port order is written out in the cell manager: a read on its turn, then every queued link write with the ports in turn, then pops and splices in turn, and a splice waits for the link writes queued before its chain.
     - ``test_bby_cellmgr.dropped_chain_with_queued_link`` makes the case happen 16 times: a dropped chain is returned while the link write of its head is queued, and a return and a pop follow within four cycles. On a copy with the fixed order removed the test still passes, because a splice also waits for the link writes owed to its chain. On a copy with both removed the test fails (a cell handed out twice). Also ``test_bby_cellmgr.read_of_queued_links``, ``test_bby_cellmgr.exhaustion_and_recovery``, ``test_stress.test_back_to_back``, ``test_exhaustion.test_exhaustion_missing_head``, ``test_recovery.test_exhaustion_recovery`` and the free-list proof (``make formal``)
   * - 19
     - One injection arm flips a word in both bank groups when both ports write in one cycle. An arm that names only bits cannot reach word 3 of a cell, where the shift byte of a straddling BFP9 group lies, and a flip into a frame for a disabled stream is never read.
     - Test gap
     - The injection register names the port, the cell within the next frame on that port, the word and the bits. Only that port applies it, and a missed injection is reported.
     - ``test_ecc.test_ecc_packings`` (single and double flips into 16-bit, BFP9 and BFP12 messages on both ports, word 3 of a cell under a straddling group, a check bit, a frame on the other port left alone), ``test_ecc.test_ecc_registers`` (misses on a cell past the frame and on a frame that is not eCPRI, refusals, withdrawal), ``test_bby_rx_parse.test_inject_flips``, ``test_inject_missed``, ``test_inject_next_frame`` and ``test_inject_line_rate``
   * - 20
     - After an underrun on a stream with spare engine cycles, the FIFO refill crosses the clocks in 2 or 3 radio cycles depending on phase, so identical traffic gives last-guard counts that differ by one.
     - Test flakiness
     - The specification gives exact counts only where the inputs are already in the FIFO, and bounds that allow one more strobe for every refill otherwise.
     - ``test_alignment.test_early_pulse_spare_engine`` (exact count, no zero), ``test_bby_align_src.test_early_pulse_exact`` and ``test_early_pulse_exact_eight_streams``, and the model's bound checks in ``test_alignment``, which take the underrun span one strobe longer for every refill
   * - 21
     - A stream stops while the read of a doubly flipped cell is in flight, and whether the word is counted, logged and raises the interrupt depends on timing that the model does not have.
     - Test flakiness
     - The memory counters count every decoded word, the specification states which reads a stop can cut short, and tests compare exactly where no stop meets a read in flight.
     - ``test_ecc.test_ecc_stop`` (a stop meets the read of a doubly flipped word, totals of finished messages exact, the rest within the allowed range), ``test_ecc.test_ecc_packings`` (exact counts with no stop)

Hitless switching
-----------------

The corrections after the grant notice and hitless switching of ratio and
coefficients were reviewed the same way before their RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - A stream switches from 30.72 to 122.88 Msps at frame S and is never armed again. With 16-bit frame numbers compared by signed distance, every current frame from S + 32,768 on counts as before S and takes the old rate, so its messages are classed early or misplaced for half of every 65,536 frames.
     - Data loss, periodic
     - Frames are compared with a boundary by their signed distances from FRAME_NOW, and a boundary is dropped once FRAME_NOW is 16,384 frames past it.
     - ``test_bby_window.boundary_expires`` (a boundary kept while FRAME_NOW passes a distance of 32,768 from it at a 2,048-cycle period, dropped at 16,384, current frames then classed by CFG's rate), ``test_bby_window.second_and_third_switch``, and the model's boundary tests (``make test``). The same case at the top level would need 32,768 frames of at least 1,024 cycles, about 33.5 million radio cycles, which is far beyond a simulation run, so it is not run there
   * - 23
     - Switching 4/1 from 30.72 to 3/2 from 122.88 Msps with the cadence changed at the pulse of frame S sends the last 16 samples of frame S-1 at the new spacing, and the other way cuts 8 samples and counts an alignment error. A due-strobe count taken from the block's rate asks for a skip two samples early.
     - Missed target
     - The cadence changes at the first strobe of frame S, TA + D_align after its pulse, and the due-strobe count takes the spacing of the cadence in force.
     - ``test_switch.test_switch_spare_engine`` (4/1 from 30.72 to 3/2 from 122.88 Msps and back, every strobe on the model's cycle, no alignment error), ``test_bby_align_src.test_switch_4_1_to_3_2_and_back``, ``test_bby_align.test_switch_cadence_gain_credit`` and ``test_switch_skips``
   * - 24
     - Six streams at 3/2 from 122.88 Msps and stream 0 at 2/1 from 30.72 arm 2/1 from 122.88, which sums to 491.52 MHz. Stream 7 is then enabled on current rates and accepted, and from frame S the engine needs 552.96 M blocks per second. Writing the pending rate after the arm changes the packet side's N_in but not the radio side's captured ratio.
     - Data loss, permanent
     - A stream with an armed switch counts at the largest of its old, new and junction rates in every enable and arm check. The pending registers and the named coefficient set are write protected while armed.
     - ``test_switch_regs.test_switch_budget`` (the case above: the arm accepted, the enable of stream 7 refused, an arm refused on its junction rate), ``test_switch_regs.test_switch_write_protect``, ``test_bby_csr_switch.test_switch_budget`` and ``test_switch_protection``
   * - 25
     - A switch in consecutive frames needs the first taken and the second armed before frame S, but the flagged block is granted only about 150 cycles before the first strobe of frame S, and with TA of 100 or more only after its pulse, so the second arm is always refused.
     - Test that cannot pass
     - One switch per stream is armed at a time, and the next for the earliest frame the checks allow. The window keeps two boundaries, so a late message of the frame before the first switch is still judged by its own rate after the second.
     - ``test_switch.test_switch_second_arm`` (the second switch armed as soon as SWITCH_DONE shows the first taken, for the earliest frame allowed, then a late message of the frame before the first switch, classed by its own rate), ``test_bby_window.second_and_third_switch``
   * - 26
     - A stream enabled with its arm frame 10 frames ahead arms a switch for 5 frames ahead. Playout starts after frame S, so no flag is ever made, the resampler keeps the old ratio while frames bring inputs at the new rate, and every frame raises an alignment error with the arm never cleared.
     - Data loss, permanent
     - The arm is refused unless S comes after the stream's arm frame, compared by signed distance from FRAME_NOW while the arm frame has not started.
     - ``test_switch_regs.test_switch_refusals`` (an arm for a frame before the arm frame refused while the arm frame has not started, one for the frame after it accepted), ``test_bby_csr_switch.test_arm_refusals``

Sub-sample timing advance and corrections after release 1.2
------------------------------------------------------------

The plan for the phase of the output commutator and the corrections after
release 1.2 were reviewed the same way before their RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - At 8/1 from 61.44 Msps the output buffer needs exactly 32 samples (7 + 7 + 16 + 2), so it has none to spare. A phase shift that adds an engine stage needs 33, and it also moves the grant-to-buffer latency, the due-strobe counts, the exact early-pulse bound and the landing of a switch take that the specification states.
     - Missed target
     - The shift adds no engine cycle. The phase is registered with the grant as one select per group of four taps and per phase, and the shift sits between the set select and the L select. The margin is stated as zero.
     - ``test_bby_src.test_phase_impulse`` and every other resampler bench test with the block checked at eight cycles from grant to output, the early-pulse, underrun and skip tests unchanged (``test_alignment.test_early_pulse_spare_engine``, ``test_early_pulse_eight_streams_3_2``, ``test_early_pulse_four_streams_4_1``, ``test_underrun_eight_streams_3_2``, ``test_underrun_four_streams_4_1``, ``test_short_underrun_spare_engine``, ``test_bby_align_src`` and ``test_bby_src.test_short_skip``)
   * - 28
     - The plan had the model take a delayed switch at the flagged block's landing "as the specification says", but the specification took it at the grant and the RTL at the landing, 16 cycles later. A test windowed on the landing lets a take 16 cycles past the specified bound pass.
     - Test gap
     - The specification takes the switch at the later of the first strobe of frame S and the landing of the flagged block, 16 cycles after its grant, and the model follows it. The flagged block carries the frame tag and is never skipped.
     - ``test_switch.test_switch_underrun`` (SWITCH_DONE compared with the model's take window, whose early end comes from the observed write of the flagged word into the sample FIFO, with the 64-cycle bound after its late end), the model's take tests

Fragment reassembly
-------------------

The plan for fragment reassembly was reviewed the same way before its RTL,
and a Murphi model of the table was checked before the unit was written
(``make model``).

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - Two messages of 32 one-cell fragments complete together on both ports. Their 62 join writes go ahead of every pop and splice under the fixed link order, the ports' prefetch runs dry in 32 cycles, and frames are dropped as no cell with 7,000 cells free.
     - Data loss
     - Joins are made as fragments arrive and take turns with pops and splices behind the ports' link writes. They also wait while either prefetch queue holds fewer than two cells, because alternation alone still dropped 18 frames in the burst test.
     - ``test_bby_cellmgr.join_burst_at_line_rate`` (bursts of 62 joins beside one-cell fragments on both ports at line rate, no frame short of a cell), ``test_bby_reassembly.line_rate_one_cell_fragments``, ``test_reassembly_load.test_one_cell_line_rate`` (one-cell fragments on both ports at line rate, no-cell count 0)
   * - 30
     - Sixteen messages of 32 fragments are interleaved and their last fragments arrive together. Joining at completion costs 496 link writes, so the last descriptor trails its arrival by about 350 radio cycles, past the gate guard G, and an on-time message is zero-filled and discarded.
     - Data loss
     - Fragments are joined as they arrive, so a completion owes at most the two joins of its completing fragment, and G is unchanged.
     - ``test_reassembly_load.test_interleaved_completion`` (16 interleaved messages of 32 fragments, all on time and played bit-exact), ``test_bby_reassembly.fragments_in_order_and_reversed`` (latency of each completion)
   * - 31
     - Fragment 0 of message s is lost and fragment 1 holds an entry. With short messages, 50 us later fragment 0 of message s + 256 matches it, the length check passes, and the message plays half of message s, once every 50 us from then on.
     - Data corruption
     - An entry is dropped once its sequence number is 64 or more behind the newest seen on its stream, and a fragment that far behind is dropped alone.
     - ``test_reassembly_load.test_stale_after_loss`` (one lost fragment followed by 512 messages of the stream, each compared with the model), ``test_bby_reassembly.lost_fragment_then_many_messages``
   * - 32
     - With the table full every new fragment is refused. When an entry times out, the next fragment is usually a later fragment of a refused message, which takes the slot until its own timeout, so only about 5 of 266 messages are reassembled long after the loss ends.
     - Data loss, lasting
     - A new message drops the earliest entry (counted as an entry drop) and takes its place, and a dropped entry's records are freed beside the live entry that replaced it.
     - ``test_reassembly_load.test_table_full_recovery`` (new messages reassembled as soon as the burst ends), ``test_reassembly_load.test_eviction_after_join``, ``test_bby_reassembly.table_full_and_recovery``
   * - 33
     - A cell that was a fragment's tail keeps its byte count of 1 in the link RAM. Reused as the only cell of a 20-byte message, unpack decodes one byte and follows a stale pointer into a cell it does not own.
     - Data corruption
     - The last cell of a message takes its count from the message's remaining bytes, and an assertion checks 1 to 64 on every other cell.
     - ``test_bby_unpack.stale_last_count`` (stale counts of 0, 1, 3, 64 and 127 on the last cell, the 20-byte case among them), ``test_reassembly_load.test_tail_cell_reuse``
