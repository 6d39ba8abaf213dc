Test plan
=========

We verify the block unit by unit with cocotb testbenches that check every
output against a Python model or an independent implementation, and then as a
whole with the top-level tests. The cases that random traffic is least likely
to reach are tied to a cover point, a ``cover property`` written with the
``BBY_COVER`` macro of ``rtl/bby_assert.svh`` in the RTL module that sees the
case. ``make coverage`` counts the cover points of the unit runs and the
top-level runs it measures, fails when one is never hit, and reports line and
branch coverage too (Coverage, section Measured figures). All 92 cover points
below are hit at this release.

A cover point is named ``c_<what>`` and is given below with its module. The
tests named are the ones written to reach the case. Random tests often hit the
same point and are only listed where they are the main source. Numbers in
parentheses are rows of the design review.

Normal operation
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - Every arrival class: on time, early, late, duplicate, outside, disabled
       and misplaced, in the order of the rules
     - ``bby_window``: ``c_class_on_time``, ``c_class_early``,
       ``c_class_late``, ``c_class_duplicate``, ``c_class_outside``,
       ``c_class_disabled``, ``c_class_misplaced``
     - ``test_bby_window.class_boundaries``,
       ``test_bby_window.disabled_comes_first``,
       ``test_bby_window.copies_on_both_ports``,
       ``test_bby_window.outside_and_slot_reuse``
   * - Insert verdicts of the sequence window
     - ``bby_reorder``: ``c_verdict_duplicate``, ``c_verdict_outside``
     - ``test_bby_reorder.anchoring_and_window_edges``,
       ``test_bby_reorder.copies_two_cycles_apart``
   * - Anchoring at s - 27 on the first insert of an unanchored stream
     - ``bby_reorder``: ``c_anchor``
     - ``test_bby_reorder.anchoring_and_window_edges``
   * - Decide outcomes: release, zero run and discard
     - ``bby_playout_result``: ``c_release``, ``c_zero_run``, ``c_discard``
     - ``test_bby_playout.single_stream_gate``,
       ``test_bby_playout.eight_streams_random``. The reorder side of each
       outcome is checked by ``test_bby_reorder.decide_outcomes``.
   * - Decision time of a stream that is not held back by its output, within
       the bound from its gate or from its previous decision
     - ``bby_playout``: ``c_decided_by_gate``
     - ``test_bby_playout.decision_time`` checks every decision of eight
       streams at the real clock ratio against the bound from the testbench's
       own gate model. The assertion ``a_decided_in_time`` checks it on every
       decision of every run.
   * - Parser drop outcomes, each cause on its own
     - ``bby_rx_parse``: ``c_outcome_bad_fcs``, ``c_outcome_malformed``,
       ``c_outcome_unknown_eaxc``, ``c_outcome_fragmented``,
       ``c_outcome_no_cell``, ``c_outcome_not_ecpri``
     - ``test_bby_rx_parse.test_outcome_causes``,
       ``test_bby_rx_parse.test_no_cell``,
       ``test_bby_rx_parse.test_no_cell_at_start``
   * - Frames with an 802.1Q tag
     - ``bby_rx_parse``: ``c_vlan_frame``
     - ``test_bby_rx_parse.test_outcome_causes``,
       ``test_bby_rx_parse.test_packings``
   * - Start-of-frame tag landing in each of the four lanes of a FIFO word
     - ``bby_unpack``: ``c_sof_lane0`` to ``c_sof_lane3``
     - ``test_bby_unpack.plain_full_messages``,
       ``test_bby_unpack.zero_runs_no_slip``, ``test_bby_unpack.random_mix``
   * - Tagged resampler blocks and blocks skipped to pay debt
     - ``bby_src``: ``c_tagged_block``, ``c_skip``
     - ``test_bby_src.test_skip_clear``,
       ``test_bby_align_src.test_early_pulse_full_engine``
   * - A block that is ready but waits for room in its stream's output
       buffer
     - ``bby_src_sched``: ``c_waits_for_room``
     - ``test_bby_src.test_pairs`` releases the output buffers slowly at
       random (one chance in ten or six in ten per cycle), and the testbench
       fails if a stream ever holds more outputs than the 32-sample buffer.
   * - A stream clear that meets one of its blocks in each engine stage, the
       output cycle included
     - ``bby_src_engine``: ``c_clear_on_output``
     - ``test_bby_src.test_clear_on_output`` clears a stream one to eight
       cycles after a grant while three other streams run on bit-exact.
   * - FIFO flush on the read side
     - ``bby_cdc_fifo``: ``c_flush``
     - ``test_bby_cdc.test_flush``
   * - A pair of words read across a change of the high word: the ToD seconds
       across a frame pulse and a counter across a carry into bits 47:32
     - ``bby_csr``: ``c_tod_high_latched``; ``bby_csr_counters``:
       ``c_counter_high_latched``
     - ``test_bby_csr.test_tod_pair_across_pulse``,
       ``test_bby_csr.test_counters``. The carry and the latch at full width,
       wrap included, are proved (``formal/csr_counter``)
   * - Writes refused by a register rule (enable checks, writes to a running
       stream or a coefficient set in use)
     - ``bby_csr``: ``c_write_refused``
     - ``test_bby_csr.test_refused_writes``,
       ``test_bby_csr.test_enable_checks``,
       ``test_bby_csr.test_radio_reset``
   * - Every interrupt cause raised while masked and while enabled, cleared by
       W1C and seen on ``irq_o``, with the sticky stream status bits
     - None at the top level
     - ``test_counters.test_interrupts`` (saturation, an early and a late
       pulse, a missed arm frame, two radio resets),
       ``test_counters.test_no_cell_interrupt`` (both ports at one beat per
       cycle run the buffer dry with NO_CELL masked)
   * - Bring-up of one stream from reset: zeros until the first on-time
       message, the first sample of every frame on its model cycle, and a
       frame period short enough for the synthesized netlist
     - None at the top level
     - ``test_top.test_bring_up`` runs at the period given in
       ``BBY_FRAME_PERIOD`` (13,440 cycles by default). The window, leads,
       timing advance and message size shrink with the late limit, which
       follows the period down to 2,304 cycles. The shortest period that
       still leaves a quiet time to read the counters is 1,344, which gives
       the same test in about a sixth of the radio cycles and is the one for
       the gate-level test.
   * - Performance point: both ports at line rate, 1,500-byte frames, eight
       16-bit 122.88 Msps streams, arrivals spread over 75 us
     - None, the figures are asserted
     - ``test_perf.test_line_rate`` checks the measured jitter span, the port
       queueing against the receive window it widens, no discard, every
       counter and the output bit-exact, and logs the peak occupancy

Payload protection
------------------

Every 16-byte word of a cell is stored with nine check bits, decoded when
unpack reads the cell, and the samples of a word that cannot be corrected are
sent as zero (Specification, Payload buffer protection). We check the code on
its own first, then each unit on its side of the buffer, and then the path
from a flip injected at a port to the samples, counters and registers.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - The code: clean words as written, every single flip of the 137 bits
       corrected, every double flip flagged and never corrected, two cycles
       from code word to result
     - None, the decoder has no case of its own to cover
     - ``test_bby_ecc.single_flips``, ``double_flips``, ``clean_words``,
       ``latency`` and ``random_stream`` check ``bby_ecc_decode`` against an
       encoder that the testbench builds from the column table of the
       specification. The proof ``formal/ecc`` (``make formal``) holds
       ``p_latency``, ``p_clean``, ``p_single`` and ``p_double`` for free data
       at full size, resting on ``p_linear`` of its linear task, which proves
       that the syndrome of a flipped word is that of the flips alone (Formal
       proofs). ``test_ecc_formal`` runs the harness in simulation on random
       data with flips at every position.
   * - Cell reads: each word decoded on its own, corrected and uncorrectable
       words counted, the lowest uncorrectable word of a read logged, and
       only the bad word poisoned
     - None named
     - ``test_bby_cellmgr.ecc_single_flips`` (every check bit and a spread
       of data bits, up to four words of a cell),
       ``test_bby_cellmgr.ecc_double_flips`` (data and data, data and check,
       check and check, in every word position) and
       ``test_bby_cellmgr.ecc_several_bad_words`` (random clean, corrected and
       uncorrectable words in every cell). The bench flips stored bits in the
       bank RAM and checks each read against the model's code table.
   * - Injection at the parser: the flip lands in the named cell, word and
       bits of the next frame on the named port, in a check bit too, and a
       frame that ends before that cell reports a miss
     - ``bby_rx_parse_inject``: ``c_inject_done``, ``c_inject_missed``,
       ``c_inject_double``, ``c_inject_check_bit``, ``c_inject_at_end``,
       ``c_inject_later_cell``
     - ``test_bby_rx_parse.test_inject_flips``,
       ``test_bby_rx_parse.test_inject_missed``,
       ``test_bby_rx_parse.test_inject_next_frame`` (an arm during a frame
       binds the next one only) and
       ``test_bby_rx_parse.test_inject_line_rate`` (arms back to back on
       frames at line rate, accepted and dropped)
   * - Zeroing in unpack: a poisoned word zeroes every sample with a bit in
       it, a poisoned shift byte zeroes its whole group, padding zeroes
       nothing, and ECC_ZEROED counts per stream
     - ``bby_unpack``: ``c_zeroed_word``, ``c_poison_in_carry``,
       ``c_poison_behind_carry``
     - ``test_bby_unpack.poison_plain``, ``poison_bfp9`` and
       ``poison_bfp12`` (groups that straddle two words or two cells, poison
       in either), ``poison_between_zero_runs`` (no zero run is counted and no
       lane slips), ``poison_random`` and ``poison_with_stops`` (nothing of a
       stop is counted)
   * - Protection registers: ECC_LOG keeps the first uncorrectable word and
       takes a word that meets the clearing write, ECC_INJECT refusals and
       withdrawal, and a take or an outcome that meets a register write
     - ``bby_csr_ecc``: ``c_withdraw_meets_take``,
       ``c_take_after_withdraw``, ``c_finish_meets_write``,
       ``c_log_meets_clear``
     - ``test_bby_csr.test_ecc_reset_values``,
       ``test_bby_csr.test_ecc_inject_refusals`` (every refusal at its edges,
       then random words against the model),
       ``test_bby_csr.test_ecc_inject_sequences``,
       ``test_bby_csr.test_ecc_log`` and ``test_bby_csr.test_ecc_counters``
       (0 to 4 words a cycle and the low-word latch). The counter proof
       (``formal/csr_counter``) tracks CORRECTED, UNCORRECTABLE and
       ECC_ZEROED too, with their carry and wrap at full width.
   * - Flips in every packing on both ports, through the whole block (19)
     - None at the top level
     - ``test_ecc.test_ecc_packings``: single and double flips into 16-bit,
       BFP9 and BFP12 messages on both ports, word 3 of a cell under a
       straddling group, a check bit, and a frame on the other port left
       alone. Output, counters, ECC_LOG and both interrupt causes match the
       model exactly.
   * - ECC_INJECT and ECC_LOG at the top level: refusals, a withdrawal, and
       misses on a cell past the frame and on a frame that is not eCPRI (19)
     - None at the top level
     - ``test_ecc.test_ecc_registers``. A frame that the parser drops may end
       either way, and the test accepts both outcomes.
   * - A stop that meets the read of a doubly flipped word (21)
     - None at the top level
     - ``test_ecc.test_ecc_stop``: the totals of the messages that finished
       are exact, and the counts that the stop can cut short lie within the
       range that the specification allows.

Hitless switching
-----------------

A switch changes a running stream's rate, ratio, coefficient set and gain at
frame S (Specification, Hitless switching). We check each unit's part with
the switch inputs driven directly, and then whole switches at the top level
against the model, which computes the outputs across the switch from the
specification's y2 definition, every strobe on its cycle and every counter
exact.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - The arm and every refusal, the budget with an armed stream at its
       largest rate, write protection, take and cancel, and a stop in the
       cycle of a take
     - ``bby_csr``: ``c_arm_accepted``, ``c_arm_refused``;
       ``bby_csr_switch``: ``c_take_meets_stop``, ``c_taken_after_cancel``
     - ``test_bby_csr_switch`` (all nine tests), ``test_switch_regs.test_switch_refusals``,
       ``test_switch_budget``, ``test_switch_write_protect``,
       ``test_switch_done_status``, ``test_switch_stop_armed``,
       ``test_switch_radio_reset_armed`` (22, 24, 26)
   * - Each message judged by the rate of its own frame, two kept
       boundaries, a boundary dropped 16,384 frames back
     - ``bby_window_rate``: ``c_rate_switch``, ``c_rate_older``,
       ``c_rate_newer``, ``c_third_switch``
     - ``test_bby_window.switch_frames_by_own_rate``, ``switch_take_cycle``,
       ``second_and_third_switch``, ``boundary_expires``,
       ``test_switch.test_switch_second_arm``, ``test_switch_late_after``
       (22, 25)
   * - Frame S filled with the new N_in and the flag on its sample 0, for a
       message and for a zero run
     - ``bby_playout_rate``: ``c_cursor_after_switch``; ``bby_unpack``:
       ``c_switch_lane0`` to ``c_switch_lane3``, ``c_switch_zero_run``
     - ``test_bby_playout.switch_fills_frame_s``, ``switch_flag_on_zero_run``,
       the unpack and cdc benches' flag tests,
       ``test_switch.test_switch_lost_first``
   * - The resampler's change at the flagged block: new L, M and set, room
       and grant notice with the block's own L, history kept
     - ``bby_src_history``: ``c_switch_granted``, ``c_switch_skipped``,
       ``c_switch_waits``
     - ``test_bby_src.test_switch_ratios``, ``test_switch_neighbour``,
       ``test_switch_skipped``, ``test_switch_room``
   * - The aligner's cadence change at the first strobe of S, gain and grant
       counts per block, the take waiting for a late flagged block, cancel
     - ``bby_align_switch``: ``c_switch_taken``, ``c_switch_cancelled``,
       ``c_flagged_after_window``
     - ``test_bby_align.test_switch_cadence_gain_credit``,
       ``test_switch_skips``, ``test_switch_waits_for_flagged_block``,
       ``test_switch_cancel``, ``test_bby_align_src.test_switch_4_1_to_3_2_and_back``
       (23)
   * - Whole switches at the top level: coefficients only and 3/2 from
       122.88 to 3/1 from 61.44 Msps on a full engine, 4/1 from 30.72 to 3/2
       from 122.88 and back on a spare engine, an underrun and an early
       pulse at frame S
     - None at the top level
     - ``test_switch.test_switch_coef_full_engine`` (no last-guard zero),
       ``test_switch_ratio_full_engine``, ``test_switch_spare_engine``,
       ``test_switch_underrun`` and ``test_switch_early_pulse`` (within the
       bounds) (23)

Sub-sample timing advance
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - The shifted coefficients against upfirdn with D + φ leading zeros,
       for every coprime (L, M), every φ below M and tap counts 1, 15 and
       48 - φ, from zero history
     - ``bby_src``: ``c_phase_granted``
     - ``test_bby_src.test_phase_impulse``, the model's phase tests
   * - The reference document's 3/5 example with 15 taps at every φ from 0
       to 4: the branch of every output and one coefficient per path
     - ``bby_src``: ``c_ratio_3_5_taps_15``
     - ``test_bby_src.test_paper_example_phase``
   * - φ carried per block across a switch, alone, with a set change and
       with a ratio change
     - ``bby_src_history``: ``c_switch_phase``
     - ``test_bby_src.test_switch_phase``,
       ``test_switch.test_switch_phase_full_engine`` (a switch of φ alone on
       a full engine, no last-guard zero)
   * - Refusals of φ >= M and of T + φ > 48 at enable and at arm, acceptance
       at the edges, CFG and PENDING_CFG read-back, the take copying φ
     - None
     - ``test_bby_csr_switch.test_phase_enable``, ``test_phase_arm``,
       ``test_phase_registers``, ``test_phase_take_and_cancel``,
       ``test_phase_full_engine``, ``test_phase.test_phase_refusals``
   * - Bit-exact output at φ = 1 beside φ = 0 on the same input, every first
       sample on the model's cycle
     - None at the top level
     - ``test_phase.test_phase_side_by_side``
   * - The NR waveform at φ = 1 against a float64 reference with the same
       delay: within 1 LSB and error power at least 80 dB below the signal
     - None at the top level
     - ``test_top.test_nr_waveform_phase``
   * - No engine cycle added by the phase (review finding 27)
     - None
     - every resampler bench test checks each block at eight cycles from
       its grant, and the early-pulse, underrun and skip tests pass unchanged
   * - The switch taken at the later of the first strobe of S and the
       landing of its flagged block (review finding 28)
     - ``bby_align_switch``: ``c_flagged_after_window``
     - ``test_switch.test_switch_underrun`` (SWITCH_DONE against the model's
       take window), the model's take tests

Fragment reassembly
-------------------

Fragments are built by the testbench from whole messages cut at chosen
bytes, and the model reassembles them by the rules of the specification. At
the top level every sample and every counter is compared with the model, and
the free count must return to 8,192 once traffic and streams have stopped.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - Fragment parsing: fragment 0 with its section header and a count up
       to 8,191, later fragments realigned from the byte after SEQ_ID, with
       and without a VLAN tag, every packing, subsequence 31 and 32, no
       sample byte, the shift checked in fragment 0 only, REASSEMBLY clear
     - ``bby_rx_parse``: ``c_fragment_first``, ``c_fragment_later``,
       ``c_fragment_residual_only``
     - ``test_bby_rx_parse`` fragment tests, ``test_fragment_short_after_reset``
       (fragment 0 of 1 to 30 bytes as the first frame after reset, every
       written cell and check bit compared), ``test_bby_rx_parse_pair``
       (both ports at line rate), ``test_framing`` (the fragment pcap decoded
       by tshark)
   * - Every packing split inside a 16-bit sample, inside a BFP group and
       into one-byte fragments, played bit-exact, and a stream's next cell
       read while its step is still being written
     - ``bby_unpack_engine``: ``c_sample_straddles_cell``,
       ``c_group_straddles_cell``, ``c_group_over_three_cells``,
       ``c_carry_only_step``; ``bby_unpack``: ``c_pick_while_owed``,
       ``c_two_steps_in_flight``, ``c_drop_behind_engine``
     - ``test_reassembly.test_fragment_packings``,
       ``test_bby_unpack.short_cells_plain``, ``short_cells_bfp``,
       ``short_cells_random``
   * - Fragments reversed, interleaved with other messages and spread over
       both ports
     - ``bby_reassembly_intake``: ``c_whole_beside_fragment``;
       ``bby_reassembly``: ``c_completion_owes_two_joins``, ``c_desc_held``
     - ``test_reassembly.test_fragment_order``,
       ``test_bby_reassembly.both_ports_same_cycle``,
       ``fragments_in_order_and_reversed``
   * - Fragment 0 lost, a middle fragment lost, a duplicate, a length
       mismatch and a second E, with every counter exact
     - ``bby_reassembly``: ``c_duplicate``, ``c_malformed_second_last``,
       ``c_malformed_above_last``, ``c_malformed_last_below_held``,
       ``c_malformed_length``
     - ``test_reassembly.test_fragment_loss``, ``test_fragment_malformed``,
       ``test_bby_reassembly.duplicates_and_malformed``
   * - A stop with entries in progress, REASSEMBLY and its timeout
       registers and their refusals
     - None
     - ``test_reassembly.test_fragment_stop``,
       ``test_reassembly_registers``,
       ``test_bby_csr.test_reassembly_registers``,
       ``test_reassembly_counters``,
       ``test_bby_reassembly.stop_with_entries``
   * - An injected double error in a fragment's tail cell
     - ``bby_unpack_engine``: ``c_poison_in_carry``, ``c_poison_in_sample_carry``,
       ``c_poison_behind_carry``
     - ``test_reassembly.test_fragment_ecc``,
       ``test_bby_unpack.short_cells_poison``
   * - Table full and recovery, eviction beside a join, stale entries after a
       loss, the timeout (review findings 31 and 32)
     - ``bby_reassembly``: ``c_eviction``, ``c_stale_entry_drop``,
       ``c_stale_fragment_drop``, ``c_timeout_drop``,
       ``c_alone_without_place``
     - ``test_reassembly_load.test_table_full_recovery``,
       ``test_eviction_after_join``, ``test_stale_after_loss``,
       ``test_timeout_outside_window``,
       ``test_bby_reassembly.table_full_and_recovery``,
       ``lost_fragment_then_many_messages``, ``timeout_drops_entry``,
       ``timeout_not_early``, ``drop_burst_keeps_every_cell``
   * - Joins beside pops and splices at line rate, and 16 interleaved
       messages of 32 fragments completing together (review findings 29 and
       30)
     - ``bby_cellmgr``: ``c_join_held_by_refill``,
       ``c_join_beside_pop``
     - ``test_bby_cellmgr.join_burst_at_line_rate``,
       ``join_lands_in_write_cycle``, ``joined_chains``,
       ``test_reassembly_load.test_one_cell_line_rate``,
       ``test_interleaved_completion``
   * - The rate of short cells per stream: one and two streams every 23
       packet cycles, eight every 44, against the bounds of the specification
       (section Short fragments), and every reassembly test's stimulus
       checked against the rule before it is sent
     - None
     - ``test_bby_unpack.cell_rate``, the model's short-fragment tests
       (``dv/model/test_model.py``), ``check_short_fragments`` in every
       ``test_reassembly`` and ``test_reassembly_load`` test
   * - A fragment's tail cell reused as a message's last cell (review finding
       33)
     - ``bby_unpack_engine``: ``c_stale_last_count``
     - ``test_bby_unpack.stale_last_count``,
       ``test_reassembly_load.test_tail_cell_reuse``

Corner cases and review findings
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Feature or risk
     - Cover points
     - Tests
   * - A missing message that straddles the sequence wrap (254 and 0 stored,
       255 lost), and a head that wraps past 255
     - ``bby_reorder``: ``c_gap_across_wrap``, ``c_head_wrap``
     - ``test_bby_reorder.missing_message_across_wrap``
   * - A duplicate that arrives after its window slot has been reused (S6)
     - ``bby_reorder``: ``c_outside_on_reused_slot``
     - ``test_bby_reorder.duplicate_after_slot_reuse``. The class that the
       window gives such a copy is checked by
       ``test_bby_window.outside_and_slot_reuse``.
   * - A stopping decide that discards a stored message, and the full stop
       sequence down to the stopped state (2, 3)
     - ``bby_reorder``: ``c_decide_stopping``; ``bby_playout``:
       ``c_stop_sequence``
     - ``test_bby_reorder.stop_right_after_insert``,
       ``test_bby_playout.stop_sequence``, which also checks that the radio
       side's run level falls as the stop starts
   * - Buffer exhaustion while a stream's head is missing, with playout
       going on by time
     - ``bby_rx_parse``: ``c_outcome_no_cell``; ``bby_playout_result``:
       ``c_zero_run_behind_stored``
     - ``test_exhaustion.test_exhaustion_missing_head``: eight streams lose
       the first message of their arm frame while 63 messages each run the
       buffer dry, and every stream keeps its cadence, plays zeros or whole
       messages, and frees every cell after the stop.
       ``test_bby_rx_parse.test_no_cell`` and
       ``test_bby_playout.single_stream_gate`` reach the two parts alone.
   * - An allocation refused because no free cell is left
     - ``bby_cellmgr_free``: ``c_alloc_refused``
     - ``test_bby_cellmgr.exhaustion_and_recovery`` (both ports keep asking
       for 50 cycles while every cell is held)
   * - A pop and a splice on a one-cell free list in one cycle (1)
     - ``bby_cellmgr_free``: ``c_pop_meets_splice``
     - ``test_bby_cellmgr.exhaustion_and_recovery``
   * - Both ports at line rate with frames back to back, alternately accepted
       and dropped, while the other sources return chains and unpack reads at
       its full rate
     - ``bby_cellmgr``: ``c_read_forwarded``; ``bby_cellmgr_free``:
       ``c_urgent_return``
     - ``test_bby_cellmgr.line_rate_min_frames`` and
       ``test_bby_cellmgr.line_rate_multi_cell_frames`` model the parsers'
       write and drop queues and check that neither holds more than two
       entries, that a link-write queue holds at most one, that no frame
       finds its cells missing and that every read answers within 16 cycles.
       ``test_bby_cellmgr.stress_traffic`` writes back to back from both
       ports and checks the read bound.
       ``test_bby_rx_parse.test_line_rate_accept_and_drop`` runs the parser
       against the slowest neighbours allowed.
   * - A dropped chain returned while the link writes of its cells are still
       queued, with a splice and a pop close behind, near exhaustion (18)
     - None named
     - ``test_bby_cellmgr.dropped_chain_with_queued_link``: every cell but
       the eight prefetched is held, both ports write back to back and a read
       stream takes every other turn at the link port. Port 0's parser drops
       a two-cell chain whose tail link write is still queued, port 1 returns
       a cell within four cycles, which is spliced onto that tail, and in half
       of the 16 attempts the bench takes an allocation so that the refill
       pops the new head. Both links a pop or splice could overtake point to
       held cells, so a stale link hands out a held cell, and the bench
       checks that every cell is handed out exactly once.
   * - A BFP group that straddles two cells
     - ``bby_unpack``: ``c_group_straddles_cell``
     - ``test_bby_unpack.bfp_straddling``
   * - A residual of 1 to 3 samples left at the end of a command (11)
     - ``bby_unpack``: ``c_residual_between_commands``
     - ``test_bby_unpack.zero_runs_no_slip``
   * - The reference paper's 3/5 example with 15 taps, checked by impulse
     - ``bby_src``: ``c_ratio_3_5_taps_15``
     - ``test_bby_src.test_paper_example``
   * - Full-scale alternating input through the filter, and saturation after
       the gain (8, 9)
     - ``bby_align_stream``: ``c_saturated_sample``
     - ``test_bby_align_src.test_full_scale_alternating_saturation`` drives
       full-scale alternating input through the resampler and the aligner
       into saturation at 3/2 and 1/1, bit-exact to the model.
       ``test_bby_src.test_full_scale`` checks that the exact sums never wrap,
       and ``test_bby_align.test_saturation`` saturates large sums fed
       straight into the aligner.
   * - Last-guard zeros, an early pulse and a late pulse (5, S2)
     - ``bby_align_stream``: ``c_last_guard_zero``; ``bby_align_cadence``:
       ``c_early_pulse``, ``c_late_pulse``
     - ``test_bby_align.test_early_and_late_pulse``,
       ``test_bby_align.test_last_guard_full_load``,
       ``test_bby_align_src.test_early_pulse_full_engine``
   * - Short skips, taken only on a full engine, and skip requests for less
       than a block of debt
     - ``bby_src``: ``c_short_skip``, ``c_short_skip_held``;
       ``bby_align_credit``: ``c_short_skip_request``,
       ``c_whole_skip_request``, ``c_skip_for_small_debt``,
       ``c_notice_covers_debt``
     - ``test_bby_src.test_short_skip``: four streams in step leave half of
       the engine idle and no short skip is taken, with at least 20 waited
       blocks granted under a short request, and then eight streams fill the
       engine and short skips are taken.
       ``test_bby_align_src.test_short_debt_spare_engine``: stream 0 of two
       3/2 streams runs dry and owes 1 to L - 1 samples, and exactly that
       many last-guard zeros are sent. The four request points of
       ``bby_align_credit`` are hit by both aligner benches
       (``test_bby_align`` and ``test_bby_align_src``), and short skips with
       the real resampler by ``test_bby_align_src``.
   * - A flush that finds its mark in a cycle with a write (taken a cycle
       later), or with a skip in the same cycle, and a skip past the debt
     - ``bby_align_stream``: ``c_found_mark_held``,
       ``c_found_mark_with_skip``, ``c_skip_past_debt``
     - ``test_bby_align.test_delay_drop`` and ``test_bby_align.test_arm_missed``
       hold a found mark while blocks arrive back to back.
       ``test_bby_align.test_last_guard_full_load`` ends flushes with a skip
       and ``test_bby_align_src.test_early_pulse_full_engine`` skips past the
       debt.
   * - Worst legal traffic: minimum-size and multi-cell frames back to back on
       both ports at one beat per cycle, accepted and dropped by turns, while
       eight streams release, discard and stop with messages stored, four of
       them in the middle of a message
     - None at the top level
     - ``test_stress.test_back_to_back`` checks every frame's outcome, every
       class and stream counter, every strobe bit-exact until it falls within
       8 cycles of the stop, and all 8,192 cells free at the end
   * - Early and late pulses on running streams at the top level (5, S2)
     - ``bby_align_cadence``: ``c_early_pulse``, ``c_late_pulse``;
       ``bby_align_stream``: ``c_last_guard_zero``; ``bby_src``: ``c_skip``
     - ``test_scenarios.test_early_and_late_pulse``: one pulse comes three
       quarters of a frame early and a later one 3,000 cycles late, on two
       streams. Every strobe falls on its model cycle. Last-guard zeros are
       accepted only from the early frame's first strobe to the first strobe
       of the next frame, because the inputs to drop do not fit in the FIFO,
       the early frame's first strobe must be one, and every other sample,
       the cut frame's included, is bit-exact. The alignment-error counter reads 1 between the
       pulses and 2 after, the last-guard counter equals the zeros seen, and
       the status bits and interrupts are set and cleared.
   * - An early pulse on a spare engine with the inputs to drop already in
       the FIFO, cutting between 1 and B outputs (20)
     - ``bby_align_cadence``: ``c_early_pulse``
     - ``test_alignment.test_early_pulse_spare_engine``: four 3/2 streams at
       half engine load see pulses 16 and 39 cycles early, which cut 6 and 14
       outputs (B is 14). Every strobe is bit-exact with no last-guard zero,
       through both pulses and the two frames after, the last-guard counter
       reads 0 and the alignment-error counter 2.
       ``test_bby_align_src.test_early_pulse_exact`` and
       ``test_early_pulse_exact_eight_streams`` check the exact case at the
       aligner, the second at 90% engine load.
   * - An early pulse at full engine load (17)
     - ``bby_align_cadence``: ``c_early_pulse``; ``bby_src``: ``c_skip``
     - ``test_alignment.test_early_pulse_eight_streams_3_2`` and
       ``test_alignment.test_early_pulse_four_streams_4_1``: the pulse comes 24
       cycles early. Zeros are accepted only on the new frame's strobes up to
       the stated bound plus one strobe for the refill, every other strobe is
       bit-exact to the end of the two frames after, and the last-guard
       counter equals the zeros seen.
   * - An underrun of about 90 and about 400 cycles at full engine load
       (17, 20)
     - ``bby_align_stream``: ``c_last_guard_zero``; ``bby_src``: ``c_skip``
     - ``test_alignment.test_underrun_eight_streams_3_2`` and
       ``test_alignment.test_underrun_four_streams_4_1``. No traffic at the
       ports can empty a FIFO, so the testbench shows unpack no free words in
       stream 3's sample FIFO from the start of the hold until stream 3
       strobes its first zero and for 90 (then 400) radio cycles more, with
       both clocks running. Zeros are accepted on stream 3's strobes from the
       hold to E plus one strobe, taking the FIFO as refilled within 64 radio
       cycles of the release. Every other strobe of every stream is bit-exact to the
       end of the two frames after, and each last-guard counter equals the
       zeros seen. The underrun of one stream alone is also tested in
       ``test_bby_align_src.test_underrun_full_engine_3_2_short`` and its
       siblings, where the bench withholds the stream's inputs.
   * - An underrun of less than one block on an engine with idle cycles,
       where a whole-block skip would send L zeros (17)
     - ``bby_align_stream``: ``c_last_guard_zero``
     - ``test_alignment.test_short_underrun_spare_engine``: two 3/2 streams
       whose blocks meet at the engine, and stream 0's FIFO writes are held
       from the same phase of the block period with spans searched for the
       shortest that gives a zero. Stream 0 then owes 1 to L - 1 samples and
       must send exactly as many zeros as it owes, and every other strobe of
       both streams is bit-exact.
   * - Withheld messages, with zero runs decided close to the cycle the
       resampler needs them
     - ``bby_playout_result``: ``c_zero_run``
     - ``test_scenarios.test_withheld_messages``: three streams lose 6 to
       10 messages, one stream across a frame boundary. Two run at the
       least late limit the enable allows, and one of those has a delay drop
       of 63 at 1/7, which leaves LATE_MIN - G + D_align cycles between a
       position's gate and the cycle the resampler needs it. One cycle less
       of late limit is refused at enable. Output is bit-exact and zero fill
       matches the model, with no last-guard zero and no alignment error.
   * - Arm frame missed, then a new enable
     - None named
     - ``test_scenarios.test_arm_missed``: the next two frames start on the
       two radio cycles after the enable is accepted, before the run level
       can cross. The stream never strobes, ARM_MISSED, STOPPED and the
       interrupt are set, an arrival is classed disabled, and a second
       enable plays two frames bit-exact.
   * - Disable, reconfigure and re-enable of a running stream (3)
     - ``bby_playout``: ``c_stop_sequence``; ``bby_csr``:
       ``c_write_refused``
     - ``test_scenarios.test_reconfigure_running``: stream 3 is stopped in
       mid-frame with messages stored and arriving, its rate, packing,
       ratio, delay drop, advance, gain and coefficients are changed, and it
       plays two frames bit-exact after a new enable. Streams 0 and 7 stay
       bit-exact throughout, and all 8,192 cells are free at the end.
   * - Full engine load from four 4/1 streams and from eight 3/2 streams,
       all at 122.88 Msps (6)
     - ``bby_src``: ``c_tagged_block``
     - ``test_scenarios.test_four_streams_4_1`` and
       ``test_scenarios.test_eight_streams_3_2``: two frames per stream
       bit-exact, with no last-guard zero and no alignment error.
   * - Block rates that sum past the radio clock, and to exactly the clock
     - ``bby_csr``: ``c_write_refused``
     - ``test_scenarios.test_block_rate_limit``: enables reaching 63/64 and
       then exactly 1 of the clock are accepted and one reaching 65/64 is
       refused. With thirds, 3/4 plus three twelfths is accepted, and after
       one stream stops, 97/96 is refused and exactly 1 again accepted.
   * - A packet reset alone in mid-traffic with messages stored, then the
       streams set up and enabled again
     - None at the top level
     - ``test_recovery.test_packet_reset_recovery``: two streams are
       bit-exact up to the reset, every register and counter reads its reset
       value after it, and FRAME_NOW takes the radio side's frame number at
       the next pulse. One stream comes back unchanged and one with a new
       rate, packing and ratio, both bit-exact with every counter and all
       cells free at the end.
   * - FRAME_LOAD and FRAME_PERIOD written while a stream runs, a load that
       takes the frame number across 0xFFFF, and copies of every message on
       both ports at once while the window's slots are reused
     - None at the top level
     - ``test_recovery.test_frame_load_wrap``: the refused writes change
       neither the running stream nor the frame numbers, even after it
       stops. After a load of 0xFFFD a stream plays frames 0xFFFF, 0 and 1
       bit-exact from 84 messages, each sent on both ports in the same cycle,
       with sequence numbers across 255 and exactly one duplicate per message.
   * - Recovery from buffer exhaustion with several heads missing
     - ``bby_rx_parse``: ``c_outcome_no_cell``
     - ``test_recovery.test_exhaustion_recovery``: six of eight streams lose
       their head message while a burst runs the buffer dry, every stream is
       stopped with the buffer full and gives back all 8,192 cells, and four
       new streams then play two frames of 1,500-byte messages bit-exact with
       every counter.
   * - A change of frame period between runs, applied at the pulse that
       ends the last frame of the old period
     - None at the top level
     - ``test_recovery.test_period_change``: two streams play two frames of
       13,440 cycles, stop, and play two frames of 9,600 cycles bit-exact
       after FRAME_PERIOD is written, with every counter, no alignment error
       and no last-guard zero.
   * - Stops with the first frames stored, before the arm pulse and between
       the arm pulse and the first strobe, then a new enable
     - ``bby_playout``: ``c_stop_sequence``
     - ``test_recovery.test_stop_before_arm``: the stream stopped after its
       arm pulse never strobes, the other plays two frames bit-exact after
       its new enable, and a third stream stays bit-exact throughout. The
       discards of each stop lie between the counts for deciding at the
       gates and as late as the design may.
   * - A radio reset after a new period and a frame number load have
       reached the radio side but before a pulse has taken them
     - None at the top level
     - ``test_recovery.test_radio_reset_pending_load``: STATUS clears after
       the reset, the lost load leaves the first pulse frame 0, and a stream
       plays two frames bit-exact on the new period with every counter and
       no alignment error.
   * - A packet reset that starts and ends inside a radio reset in
       mid-traffic
     - None at the top level
     - ``test_recovery.test_overlapping_resets``: STATUS shows BUSY and an
       otherwise valid enable is refused while the radio side is held, no
       interrupt is raised, every register reads its reset value after both
       resets, and two streams set up again play bit-exact.
   * - The last free cells sitting in the prefetch queue of an idle port
     - ``bby_cellmgr_free``: ``c_borrow_second``, ``c_borrow_beside_owner``,
       ``c_borrow_last``, ``c_last_cell_contested``
     - ``test_buffer_fill.test_one_port_uses_every_cell``: port 0 alone fills
       the buffer with 24-cell messages and then one-cell messages, and the
       outcome counters, FREE_CELLS 0 and HIGH_WATER 8,192 are compared with
       a count of the cells each message takes. In the cell manager's bench,
       ``idle_port_strands_no_cell`` takes all 8,192 cells from one port
       before its first refusal, from the first-use range and again from the
       free lists, and ``both_ports_take_the_last_cells`` has both ports ask
       with 1 to 4 cells left in one queue.
   * - A result that rounds to -32,768, ties at both ends of the range
     - None at the top level
     - ``test_rounding.test_round_then_saturate``: three taps (131071, 4, 1)
       at unity gain give -32,768.4, ties, neighbours 2^-17 away and
       32,767.3 and 32,767.5, with every strobe, SATURATED and
       IRQ_STATUS.SATURATION against the rounding rule and the model. The
       aligner's ``test_saturation_bounds`` drives products around both
       bounds and the half-way points with eight gains against exact
       fractions.
   * - A FRAME_PERIOD or FRAME_LOAD write that meets the end of a radio reset
       or of power-up and the period resend
     - ``bby_csr_global``: ``c_write_behind_crossing``
     - ``test_period_resend``: a write completes on each packet cycle 0 to 20
       after a radio reset or power-up, at two clock phases, with assertions
       on, and is either refused or applied, as FRAME_NOW and an idle stream
       strobing on the period in force show. The register bench's
       ``test_timebase_write_meets_resend`` sweeps the same over its crossing
       stand-in and counts a load as blocked until STATUS.BUSY clears.
   * - The run acknowledge through every move of the stop sequence
     - None
     - ``test_bby_align.test_run_acknowledge_stop_sequence`` checks the
       acknowledge, the resampler's run level and the flush at every clock
       against a cycle model, through stops from run, armed and missed, a
       run that comes back during the clear and a packet reset. A glitch of
       a decode cannot be seen in a simulation without delays, so that the
       acknowledge leaves from a flop is shown by the RTL and by
       ``a_ack_register``.
