# Banbury-JB

Banbury-JB is an eight-stream downlink fronthaul jitter buffer for a mid-band
5G radio unit. It takes eCPRI IQ data messages from two 25GbE MACs, holds them
in a 512 KB shared cell buffer with a 64-message reorder window per stream,
classes every arrival against its receive window, zero-fills what is missing,
and resamples each stream with a rational L/M polyphase filter into the
up-converter, every sample on its own radio cycle.

This is release 1.4. It adds reassembly of fragmented messages to release
1.3, which brought sub-sample timing advance, to release 1.2 with hitless
switching of ratio and coefficients, and to release 1.1 with its SECDED code
on the payload buffer. With the REASSEMBLY bit set, messages that the sender
split at the eCPRI layer are joined again in a table of 16 messages in
progress and then classed and played like any other. The ID register reads
0x42424A14 (BBJ and 1.4).

This tree also holds the corrections to release 1.4. A port whose prefetch
queue is empty now takes free cells from the other port's queue, so every
one of the 8,192 cells is used before a frame is dropped as no cell. A result
that rounds to -32,768 is no longer counted as saturated. FRAME_LOAD is
refused while the radio side is in reset, where it used to be taken and
lost. Every level that crosses the clocks leaves a flop, and the constraints
hold every crossing to one period of the receiving clock and time the stated
clocks exactly. The design was synthesized and every unit laid out again.

```
 MAC0 AXIS ─► rx_parse ─┐                         ┌─► cellmgr (8 banks, link RAM, free lists)
 MAC1 AXIS ─► rx_parse ─┼── cell writes ──────────┘        ▲ reads, joins, chain returns
                        └─► reassembly ─► window ─► reorder ◄─► playout ─► unpack ─► cdc ══╗
 timing unit ─► timebase ─► cdc time view ─► reassembly, window, playout                   ║ clk_radio
 APB4 ─► csr (registers, counters, coefficients, interrupts)                               ▼
                                                    DUC ◄── align ◄── src (96 multipliers) ◄╝
```

## Features

- Two 64-bit AXI4-Stream MAC ports at 25GbE line rate, `tready` never held off outside reset.
- Ethernet with an optional 802.1Q tag, eCPRI revision 1 IQ data messages, a
  16-entry eAxC table per port, and drops counted by cause (bad FCS, not
  eCPRI, malformed, fragmented, unknown eAxC, no free cell).
- 16-bit, 9-bit and 12-bit block floating point payload.
- 512 KB shared buffer of 8,192 cells in eight single-port banks, with two
  linked free lists and a chain return of any length in one link write.
- A Hsiao SECDED code of 9 check bits on every 128-bit bank word, in the
  macros' spare columns. Single-bit errors are corrected and counted, and
  every sample that an uncorrectable word touches is sent as zero and
  counted per stream, with an error log, two interrupt causes and an error
  injection register for firmware self-test.
- Per-stream arrival classes (on time, early, late, duplicate, outside,
  disabled, misplaced), a 64-message reorder window with modular sequence
  arithmetic, and playout by time with zero runs and whole discard of a
  passed message.
- Gray-pointer sample FIFOs and a time-base crossing between the 600 MHz
  packet clock and the 491.52 MHz radio clock, with each domain's reset
  handled alone.
- A rational L/M resampler (L and M coprime, 1 to 8, up to 48 taps of 18
  bits, eight coefficient sets) on 96 multipliers, following the optimum
  polyphase realization of "Polyphase Realisation of Fractional Sample Rate
  Converters", with exact sums.
- Per-stream 18-bit gain with one rounding (half to even) and one
  saturation, a per-stream delay drop and timing advance, alignment to the
  frame pulse with last-guard zeros, and recovery after an early pulse or an
  underrun that counts the resampler's granted outputs, with no last-guard
  zero at all where the new frame is already buffered, and no skip past the
  debt on an engine with idle cycles.
- Hitless switching: firmware writes a pending rate, ratio, coefficient set, phase
  and gain and arms a switch frame S. The arm is checked (budget at the
  largest of the old, new and junction block rates, window of frame S not
  yet open, S after the arm frame), each message is classed by the rate of
  its own frame with two kept boundaries, and from sample 0 of frame S the
  resampler, gain and cadence change block by block with the filter history
  kept. A status bit and an interrupt report the take, and a stop cancels.
- Sub-sample timing advance: a per-stream phase φ from 0 to M - 1 takes every
  output from polyphase branch (nM - D - φ) mod L, which delays the waveform by
  φ x cps / L radio cycles (half an output sample per step at 3/2 from
  122.88 Msps) with the same strobes, blocks and engine latency. The phase is
  checked at enable and at arm and switched hitlessly with the ratio.
- Fragment reassembly: fragments of up to 32 per message and 8,191 samples,
  split at any byte and arriving in any order on either port, are joined in
  a table of 16 messages in progress as they arrive, with one link write per
  pair of neighbours. Duplicates, stale sequence numbers, a full table, a
  timeout, a stop and malformed messages each free every cell exactly once
  and are counted per stream. Unpack reads cells of 1 to 64 bytes, and the
  specification states the least bytes per cell that a stream needs at each
  rate.
- APB4 registers with refused writes answered by PSLVERR, 48-bit counters
  for every arrival class and event, and a level interrupt.

## Build and test

The test command, which CI runs on a clean clone, is

```
make ci
```

It runs six targets. `make lint` runs Verilator with `-Wall` and slang on the
shipped file list `rtl/bby_top.f` (the RAM macro models are in
`rtl/sim_macros.f`). `make test` runs every unit testbench, the top-level
tests, the simulation runs of the formal harnesses and the model's own
tests, and ends with a line of passed and failed counts. `make elab`
elaborates the whole design and refuses latches, combinational loops and
undriven or multiply driven nets. `make coverage` measures line and branch
coverage and the test plan's cover points under Verilator, from every unit
run and the top-level lines chosen in `dv/coverage/top_runs.txt` (the others
add no line, branch or cover point, which `--all-top` checks). `make formal` runs
the SymbiYosys proofs. `make mutants` applies the deliberate one-line faults of
`dv/mutants/mutants.tsv` (30, and 37 more drawn for later features and
corrections) to copies of the RTL and runs each against its unit test.

`make test` also runs the performance point, and `make perf` runs it alone.
Outside CI, `make model` runs the protocol models, `make synth` and
`make pnr` the synthesis and layout flow, and `make reset-check` and
`make gate-test` the synthesized netlist in the simulator. The
tools behind each target and their versions are listed in `tools/README.rst`.
Python packages are pinned in `dv/requirements.txt`, and `.ci/run` installs
them and the eCPRI dissector. On the final RTL and tests `.ci/run` passed on a clean
clone with an empty `HOME`, held to two cores, in 48.3 minutes (746 tests,
coverage, formal and the 67 mutant rows), beside the gate-level test for its
first 35 minutes.

## Measured results

Each figure was measured on the RTL of release 1.4 with its corrections by
the make target beside it, except where a row names an earlier release. A target that was not met
says so.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Output against the Python model | bit-exact | bit-exact in every top-level test | `make test` |
| Fragment reassembly against the model | bit-exact, counters exact | bit-exact with every counter exact in 14 top-level tests: every packing cut inside a sample, inside a group and into one-byte fragments, reversed, interleaved and over both ports, lost, duplicate and malformed fragments, a stop, REASSEMBLY clear, a double error in a tail cell, the table full and its recovery, one lost fragment followed by 512 messages, 16 interleaved messages of 32 fragments on time, one-cell fragments at line rate with no frame short of a cell, and the timeout | `make test` (`test_reassembly`, `test_reassembly_load`) |
| Output against a float64 reference with the same quantized coefficients | within 1 LSB | worst sample 0.50 LSB, at phase 0 and at phase 1 | `make test` (`test_nr_waveform`, `test_nr_waveform_phase`) |
| Error power, py3gpp 100 MHz NR downlink at 12 dB backoff, 16-bit packing | at least 80 dB below the signal | 85.9 dB below, at phase 0 and at phase 1 | `make test` (`test_nr_waveform`, `test_nr_waveform_phase`) |
| First sample of every frame against the model's radio cycle | zero deviation through loss, reorder and bring-up | 0 cycles | `make test` (`test_bring_up`, `test_streams`, `test_scenarios`, `test_alignment`) |
| Hitless switching of ratio and coefficients against the model | bit-exact, every strobe on the model's cycle, counters exact | bit-exact and on the cycle in all 8 data-path tests (full engine, spare engine and back, second arm, lost and late messages; underrun and early pulse within the bounds), every refusal and the cancel by a stop or a radio reset in 6 register tests | `make test` (`test_switch`, `test_switch_regs`) |
| Sub-sample timing advance against the model | bit-exact, every first sample on the model's cycle, counters exact | bit-exact with phase 1 beside phase 0 on the same input, a switch of the phase alone on a full engine with no last-guard zero, every refusal of the phase at enable and at arm | `make test` (`test_phase`, `test_switch_phase_full_engine`) |
| Both ports at 25GbE line rate, 1,500-byte frames, eight uncompressed 122.88 Msps streams, arrivals jittered uniformly across 75 us | no on-time message discarded | 75.38 us of jitter, none discarded, 0.644 beats per cycle per port | `make test` (`test_perf`) |
| Peak buffer occupancy at that point | reported | 4,400 of 8,192 cells (275 KB) | `make test` (`test_perf`) |
| Every cell used before a frame is dropped as no cell, one port idle | 8,192 cells, free plus held always 8,192 | FREE_CELLS 0 and HIGH_WATER 8,192 at the first no-cell drop, every outcome counter exact | `make test` (`test_buffer_fill`) |
| Line and branch coverage of the RTL | 90% of lines and of branches, every exclusion with a reason | 99.5% of lines (5,598 of 5,625), 98.8% of branches (1,810 of 1,832), 6 exclusions, each with a reason | `make coverage` |
| Cover points of the test plan | every one hit | 125 of 125 | `make coverage` |
| Deliberate one-line faults | 30, each killed or proved equivalent, at most two waived | 67 rows (30, and 37 more drawn for the later features and corrections): 60 killed, 6 proved equivalent (M23, M26, M53, M61, M62, M66), 1 waived (M14) | `make mutants` |
| Formal proofs (free lists, sample FIFO, reorder, 48-bit counters, payload code) | proved | all five proved, unbounded (k-induction and PDR), and every cover task reached | `make formal` |
| Layout unit by unit: routing | every net routed, no router DRC violation | all 12 units laid out again from the final netlist, no unrouted net and no DRC violation | `make pnr` |
| Layout unit by unit: timing at the slow and fast corners | no negative setup or hold slack | all 12 units; worst setup +63.9 ps (`bby_cdc`, slow corner), worst hold +7.5 ps (`bby_reorder`, fast corner) | `make pnr` |
| Each routed netlist against its RTL | proved equal | 35 of 35 checks (`bby_src` and `bby_csr` one submodule at a time) | `make pnr` |
| Synthesized netlist, one top-level test | passes | passes (`test_bring_up` at a 1,344-cycle frame, 1,512 strobes compared, none differ, 47 minutes with four threads beside layout and CI; the test sends whole messages only) | `make gate-test` |
| Synthesized netlist from X | every control output known after reset | every control output known | `make reset-check` |
| Full-size synthesis at the slow corner | timed at 600 and 491.52 MHz | met: 639,846 cells, no failing endpoint, worst slack +44.6 ps (packet) and +163.4 ps (radio) | `make synth` |
| Paths between the clocks | within one period of the receiving clock | worst +373.5 ps into the radio clock and +1,463.7 ps into the packet clock in full-size synthesis; within each unit's share in every layout (worst +221.5 ps, `bby_cdc`) | `make synth`, `make pnr` |

The design is laid out unit by unit from one configuration and one SDC,
because it is far over 40,000 cells. Synthesis and layout details are in
`syn/README.rst`, and every miss and open item is in
`doc/known_issues.rst`.

## Documents

- `doc/interface.rst`: everything seen at the ports and registers.
- `doc/design.rst`: how the units share the work.
- `doc/cdc.rst`: the clock and reset crossings.
- `doc/design_review.rst`: the review of the plan and the test for each finding.
- `doc/test_plan.rst`, `doc/coverage.rst` and `doc/formal.rst`: what is verified and how.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `sw/bby_regs.h`: register addresses and fields for software.
