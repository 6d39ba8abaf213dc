Clock domain crossing
=====================

The packet side runs on ``clk_pkt_i`` (600 MHz) and the radio side on
``clk_radio_i`` (491.52 MHz). The two clocks are asynchronous, and every
signal that passes between them goes through ``bby_cdc``. We use three kinds
of crossing only: a Gray-coded count that moves by one step per source cycle,
a value held stable by a request and acknowledge handshake, and a
quasi-static value that only changes while its consumer ignores it. Single
bits pass through ``bby_sync_bit`` and resets through ``bby_sync_reset``.
Data synchronizers have three stages and peer-reset synchronizers two, for a
reason explained under Resets.

Normal operation
----------------

Samples
~~~~~~~

Each stream has its own asynchronous FIFO (``bby_cdc_fifo``) of 16 words of
``sample_word_t``. The write pointer is kept in binary and Gray form on the
packet side, and the Gray form is synchronized to the radio side, and the
same is done for the read pointer in the other direction. The storage is a
flop array written on the packet clock. The radio side reads the word at its
read pointer directly, which is safe because a word is only read after its
write pointer step has been synchronized, three radio cycles or more after
the write.

The packet side sees ``fifo_free_o``, the free words computed from its own
pointer and the synchronized read pointer. The count is registered from the
pointer after the current write, so it already covers every write of earlier
cycles. Because the read pointer arrives late, the count can be lower than
the truth but never higher.

The radio side sees the oldest word on ``fifo_rd_word_o`` whenever
``fifo_rd_valid_o`` is high and takes it with ``fifo_rd_ready_i``. A word
written on packet cycle n is visible about three to four radio cycles later.
A flush (``fifo_flush_i``) walks the read pointer up to the synchronized
write pointer one word per cycle, with ``fifo_rd_valid_o`` held low. We avoid
a jump of the read pointer because a jump changes several Gray bits at once,
and the packet side could then see a pointer that never existed. A full FIFO
is therefore flushed in 16 cycles. The aligner keeps the flush high for its
whole stop sequence and while a stream is stopped, so this is never the
limit.

Time
~~~~

The radio cycle counter of ``bby_timebase`` is turned into Gray code in a
radio register and synchronized to the packet side, where it is converted
back to binary and registered as ``time_now_o``. The count steps by exactly
one per radio cycle, so only one bit moves at a time. The packet side view
lags the radio counter by 1 to 8 radio cycles. In simulation with random
clock phases it stayed at 3 to 4 cycles.

Frame epochs
~~~~~~~~~~~~

``bby_timebase`` raises ``frame_start_o`` one cycle after the cycle in which
``frame_pulse_i`` was high, with the new frame number and period on its
outputs. The epoch of a frame is the pulse cycle itself, so the crossing keeps
the cycle count and ToD of the previous cycle in registers and captures
those at frame start. For example, a pulse on radio cycle 1000 gives
``frame_start_o`` on cycle 1001 and an epoch of 1000, with the ToD that was
on ``tod_sec_i`` and ``tod_nsec_i`` during cycle 1000.

The captured frame, epoch, period and ToD cross together in one handshake
(``bby_cdc_hold``). The source keeps the newest value and sends it once the
previous transfer has been acknowledged, so a quick run of frame starts ends
with the latest one on the packet side. A transfer takes about eight packet
cycles.

Period and frame load
~~~~~~~~~~~~~~~~~~~~~

A pulse on ``period_update_i`` or ``frame_load_update_i`` copies the value
into a register of the crossing, which then sends it with its own handshake.
The radio side receives it as a one-cycle ``period_radio_valid_o`` or
``frame_load_radio_valid_o``. ``update_busy_o`` is high from the cycle after
the update pulse until the acknowledge has returned, about eight packet
cycles. The current ``FRAME_PERIOD`` is sent again by itself whenever the
crossing comes back from either reset, so the radio side never keeps a period
that the registers no longer hold.

Run levels and events
~~~~~~~~~~~~~~~~~~~~~

Each stream's run level goes to the radio side, and its acknowledge comes
back, through a two-stage ``bby_sync_bit``. Both are levels that change
rarely, and the stream control waits for the acknowledge before it relies on
the other side.

Radio events (``radio_event_t`` per stream) are pulses of at most one per
kind and cycle. Each of the 40 event bits drives a three-bit running count on
the radio side, stored in Gray code, which steps by at most one per radio
cycle. The packet side follows each count by one step per packet cycle and
pulses ``radio_event_o`` once per step. The packet clock is the faster one,
so the follower never falls more than one step behind, and an assertion
checks exactly that. The switch taken by the radio side crosses as one of
these events.

The arm level of a hitless switch (``switch_arm_pkt_i``) crosses through a
two-stage ``bby_sync_bit`` like the run level, and ``switch_arm_radio_o`` is
held low while the radio side is blocked by either reset. After a block we
pass the level on only once it has been seen low. A radio reset makes the
packet side stop every stream, which cancels its arm, but that fall can
arrive after the radio side has left its block, and the aligner would then
take the stale level as a new arm. The aligner captures the switch values
and frame from the registers on the rising edge of the synchronized arm with
no synchronizer of their own. The registers refuse writes to them while the
switch is armed, and they are stable from the cycle in which the arm rises on
the packet side, so they have settled for at least a full radio cycle when
they are captured. After a fall the registers keep the arm low for at least
eight packet cycles, so the radio side sees every cancel before the next arm,
and a simulation check in ``bby_cdc`` reports a shorter low.

Sources of the crossings
~~~~~~~~~~~~~~~~~~~~~~~~

Every signal that enters a synchronizer, a Gray count or a held value comes
straight from a flop of the sending clock. Logic in front of a synchronizer
can glitch as its inputs change at different times, and a glitch caught by
the first stage looks like a real change. The aligner's run acknowledge is
therefore a flop of its own, loaded from the next state, and the ready levels
of both resets are synchronized from their flops and inverted only on the
receiving side. The period and load strobes of the register block start a
handshake on the packet side and never cross themselves.

.. list-table::
   :header-rows: 1

   * - Signal
     - Source flop
     - Enters
   * - Run level, per stream
     - ``radio_run_q`` (``bby_playout``)
     - ``u_sync_run``
   * - Run acknowledge, per stream
     - ``run_ack_q`` (``bby_align_cadence``)
     - ``u_sync_run_ack``
   * - Ready level of each reset
     - settle flops of ``bby_cdc``
     - ``u_sync_radio_reset``, ``u_sync_pkt_reset``
   * - Switch arm, per stream
     - ``armed_q`` (``bby_csr_switch``)
     - ``u_sync_switch_arm``
   * - FIFO write and read pointers
     - ``wr_gray_q``, ``rd_gray_q`` (``bby_cdc_fifo``)
     - ``bby_cdc_gray``
   * - FIFO storage
     - ``mem_q`` (``bby_cdc_fifo``)
     - radio-side read, after the pointer step
   * - Radio cycle count
     - ``cycle_gray_q`` (``bby_cdc``)
     - ``u_sync_cycle``
   * - Epoch, period and frame load
     - ``send_q``, ``req_q``, ``ack_q`` (``bby_cdc_hold``)
     - the handshake's synchronizers
   * - Radio events
     - ``gray_q`` (``bby_cdc_event``)
     - ``bby_cdc_gray``
   * - Stream configuration, switch values and frame
     - ``cfg_q``, ``pending_q``, ``frame_q`` (``bby_csr_streams``, ``bby_csr_switch``)
     - aligner capture, quasi-static
   * - Coefficients and tap counts
     - ``coef_q``, ``tap_count_q`` (``bby_csr_coef``)
     - resampler, quasi-static

Crossing paths
--------------

Every crossing ends at a flop of the receiving clock, either inside
``bby_cdc`` or in the unit that reads it. The table gives each one, where it
ends, the delay it may take from the clock pin of its source flop to that
flop, and the runs that measure it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Kind
     - Reason it is safe
     - Ends in
     - Limit
     - Measured by
   * - FIFO write pointer
     - pkt to radio
     - 5 per stream
     - Gray
     - Moves by one word per packet cycle or returns to zero while the radio
       side is blocked
     - ``bby_cdc``
     - one radio period
     - full-size synthesis, layout of ``bby_cdc``
   * - FIFO read pointer
     - radio to pkt
     - 5 per stream
     - Gray
     - Moves by one word per radio cycle, also during a flush, or returns to
       zero while the packet side is blocked
     - ``bby_cdc``
     - one packet period
     - full-size synthesis, layout of ``bby_cdc``
   * - FIFO storage
     - pkt to radio
     - 136 x 16 per stream
     - Held
     - A word is read only after its write pointer step has been synchronized,
       and is not written again before the read pointer step has come back
     - ``bby_src``
     - one radio period, 0.30 of it in ``bby_cdc``
     - full-size synthesis, layouts of ``bby_cdc`` and ``bby_src``
   * - Radio cycle count
     - radio to pkt
     - 40
     - Gray
     - Steps by one per radio cycle
     - ``bby_cdc``
     - one packet period
     - full-size synthesis, layout of ``bby_cdc``
   * - Epoch, period and ToD
     - radio to pkt
     - 160
     - Handshake
     - Held in the source register from request until the acknowledge returns
     - ``bby_cdc``
     - one packet period
     - full-size synthesis, layout of ``bby_cdc``
   * - Period
     - pkt to radio
     - 24
     - Handshake
     - Held in the source register from request until the acknowledge returns
     - ``bby_cdc``
     - one radio period
     - full-size synthesis, layout of ``bby_cdc``
   * - Frame load
     - pkt to radio
     - 16
     - Handshake
     - Held in the source register from request until the acknowledge returns
     - ``bby_cdc``
     - one radio period
     - full-size synthesis, layout of ``bby_cdc``
   * - Request and acknowledge toggles
     - both
     - 1 each
     - Bit
     - Single bits, three-stage synchronizers
     - ``bby_cdc``
     - one period of the receiving clock
     - full-size synthesis, layout of ``bby_cdc``
   * - Run level
     - pkt to radio
     - 1 per stream
     - Bit
     - Single level, two-stage synchronizer
     - ``bby_cdc``
     - one radio period, 0.30 of it in ``bby_playout``
     - full-size synthesis, layouts of ``bby_playout`` and ``bby_cdc``
   * - Run acknowledge
     - radio to pkt
     - 1 per stream
     - Bit
     - Single level, two-stage synchronizer
     - ``bby_cdc``
     - one packet period, 0.30 of it in ``bby_align``
     - full-size synthesis, layouts of ``bby_align`` and ``bby_cdc``
   * - Switch arm level
     - pkt to radio
     - 1 per stream
     - Bit
     - Single level, two-stage synchronizer, low for at least eight packet
       cycles between two arms
     - ``bby_cdc``
     - one radio period, 0.30 of it in ``bby_csr``
     - full-size synthesis, layouts of ``bby_csr`` and ``bby_cdc``
   * - Radio events
     - radio to pkt
     - 3 per event bit
     - Gray
     - Steps by at most one per radio cycle, and the faster packet clock keeps
       up
     - ``bby_cdc``
     - one packet period
     - full-size synthesis, layout of ``bby_cdc``
   * - Peer reset
     - both
     - 1 each
     - Bit
     - Single levels, held for eight cycles beyond the reset itself
     - ``bby_cdc``
     - one period of the receiving clock
     - full-size synthesis, layout of ``bby_cdc``
   * - Stream configuration
     - pkt to radio
     - 127 per stream
     - Quasi-static
     - Writes are refused unless the stream is stopped, and the aligner
       captures it when the synchronized run level rises
     - ``bby_align``
     - one radio period, 0.30 of it in ``bby_csr``
     - full-size synthesis, layouts of ``bby_csr`` and ``bby_align``
   * - Coefficients and tap counts
     - pkt to radio
     - 18 x 48 x 8
     - Quasi-static
     - Writes are refused while a stream that uses the set is not stopped, or
       while an armed switch names it
     - ``bby_src``
     - one radio period, 0.30 of it in ``bby_csr``
     - full-size synthesis, layouts of ``bby_csr`` and ``bby_src``
   * - Switch values and frame
     - pkt to radio
     - 47 per stream
     - Quasi-static
     - Writes are refused while the switch is armed, and the aligner captures
       them when the synchronized arm rises
     - ``bby_align``
     - one radio period, 0.30 of it in ``bby_csr``
     - full-size synthesis, layouts of ``bby_csr`` and ``bby_align``

The limit of one period of the receiving clock keeps the bits of a Gray count
or of a stored word within one cycle of each other, and it is measured with
the clock trees left out, because the two trees have no relation. The
synchronized bits and the quasi-static values would need no bound at all, but
they take the same one, so that one rule covers every path between the
clocks. Hold is not checked between the clocks.

A crossing that ends in another unit is timed whole only when the design is
synthesized at full size. When the units are laid out one by one, the sending
unit may use 0.30 of the receiving period and the receiving unit the rest,
for example 610.4 ps from a storage flop of ``bby_cdc`` to ``fifo_rd_word_o``
and 1,424.2 ps from ``fifo_word_i`` to the flop in ``bby_src``, setup
included.

Resets
------

Each domain resets its own flops asynchronously, and learns of the other
domain's reset through a two-stage synchronizer (``radio_in_reset_o`` on the
packet side, ``pkt_in_reset_o`` on the radio side). A side that sees its peer
in reset first blocks its FIFO access and its valid strobes, and then returns
its half of every crossing to idle on its own clock. The free counts read
zero, the FIFO pointers go to zero, handshakes drop their request or
acknowledge and forget pending values, and the event followers clear their
counts. Nothing is cleared asynchronously by the peer's reset. We do it this
way because an asynchronous clear of flops that feed running logic in the
other domain lets some flops see the old value and some the new, so a FIFO
word can be lost or freed twice.

Three details make this safe:

* A reset announcement is stretched to eight cycles beyond the reset itself
  (``bby_sync_reset`` with eight stages, ``SETTLE_STAGES``). The peer
  therefore always sees it, even for a reset pulse shorter than one of its
  clock cycles, and the resetting side stays blocked until the peer has
  cleared its half and the result has travelled back through the
  synchronizers.
* Data synchronizers have three stages and the peer-reset synchronizers two.
  When a reset disturbs a Gray pointer or a request toggle, the peer learns of
  the reset no later than it sees the disturbed value, so it never acts on it.
* While the radio side is away, the packet side holds ``time_now_o`` and the
  last epoch. The first pulse after the radio reset replaces the epoch.

After a radio reset the packet side sends the current period again, and a
frame load that was still on its way is lost. After a packet reset the radio
side keeps its time base running and receives the period again once the
packet side is back.
