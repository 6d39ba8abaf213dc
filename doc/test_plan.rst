Test plan
=========

We verify the block unit by unit with cocotb testbenches that check every
output against a Python model or an independent implementation, and then as a
whole with the top-level tests. The cases that random traffic is least likely
to reach are tied to a cover point, a ``cover property`` written with the
``BBY_COVER`` macro of ``rtl/bby_assert.svh`` in the RTL module that sees the
case. ``make coverage`` counts the cover points of the unit runs and the
top-level runs it measures, fails when one is never hit, and reports line and
branch coverage too (Coverage, section Measured figures). All 53 cover points
below are hit at this release.

A cover point is named ``c_<what>`` and is given below with its module. The
tests named are the ones written to reach the case. Random tests often hit the
same point and are only listed where they are the main source.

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

Corner cases and review findings
--------------------------------

Numbers in parentheses are rows of the design review.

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
       ``test_alignment.test_underrun_four_streams_4_1`` stop the packet clock,
       which drains every stream, and start it again 90 or 400 cycles after
       stream 3 strobes its first zero. Zeros are accepted from the stop to E
       plus one strobe, taking the FIFO as refilled 64 cycles after the
       restart, and every stream is bit-exact after that to the end of the two
       frames after. The last-guard counter is not compared, because the event
       crossing needs a running packet clock. Both tests stop the packet
       clock, which the specification does not allow, and are listed as
       known failures, because no traffic at the ports makes a FIFO run dry.
       The underrun of one stream alone is tested in
       ``test_bby_align_src.test_underrun_full_engine_3_2_short`` and its
       siblings, where the bench withholds the stream's inputs.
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
