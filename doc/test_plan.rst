Test plan
=========

We verify the block unit by unit with cocotb testbenches that check every
output against a Python model or an independent implementation, and then as a
whole with the top-level tests. The cases that random traffic is least likely
to reach are tied to a cover point, a ``cover property`` in the assertion
section of the RTL module that sees the case. The coverage flow counts the
cover points of every unit and top-level run and fails when one is never hit
(see the coverage document). Line and branch coverage are reported there too.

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
     - ``bby_playout``: ``c_release``, ``c_zero_run``, ``c_discard``
     - ``test_bby_playout.single_stream_gate``,
       ``test_bby_playout.eight_streams_random``. The reorder side of each
       outcome is checked by ``test_bby_reorder.decide_outcomes``.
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
   * - FIFO flush on the read side
     - ``bby_cdc_fifo``: ``c_flush``
     - ``test_bby_cdc.test_flush``
   * - Writes refused by a register rule (enable checks, writes to a running
       stream or a coefficient set in use)
     - ``bby_csr``: ``c_write_refused``
     - ``test_bby_csr.test_refused_writes``,
       ``test_bby_csr.test_enable_checks``,
       ``test_bby_csr.test_radio_reset``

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
       ``test_bby_playout.stop_sequence``
   * - Buffer exhaustion while a stream's head is missing, with playout
       going on by time
     - ``bby_rx_parse``: ``c_outcome_no_cell``; ``bby_playout``:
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
     - ``bby_align_stream``: ``c_last_guard_zero``, ``c_early_pulse``,
       ``c_late_pulse``
     - ``test_bby_align.test_early_and_late_pulse``,
       ``test_bby_align.test_last_guard_full_load``,
       ``test_bby_align_src.test_early_pulse_full_engine``
