# Banbury-JB

Banbury-JB is an eight-stream downlink fronthaul jitter buffer for a mid-band
5G radio unit. It takes eCPRI IQ data messages from two 25GbE MACs, holds them
in a 512 KB shared cell buffer with a 64-message reorder window per stream,
classes every arrival against its receive window, zero-fills what is missing,
and resamples each stream with a rational L/M polyphase filter into the
up-converter, every sample on its own radio cycle.

```
 MAC0 AXIS ─► rx_parse ─┐                         ┌─► cellmgr (8 banks, link RAM, free lists)
 MAC1 AXIS ─► rx_parse ─┼── cell writes ──────────┘        ▲ reads, chain returns
                        └─► window ─► reorder ◄─► playout ─► unpack ─► cdc ══╗
 timing unit ─► timebase ─► cdc time view ─► window, playout                 ║ clk_radio
 APB4 ─► csr (registers, counters, coefficients, interrupts)                 ▼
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
  frame pulse with last-guard zeros and recovery at full engine load.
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
coverage and the test plan's cover points under Verilator. `make formal` runs
the SymbiYosys proofs. `make mutants` applies 30 deliberate one-line faults to
copies of the RTL and runs each against its unit test.

Outside CI, `make perf` runs the performance point, `make model` the protocol
models, and `make synth` and `make pnr` the synthesis and layout flow. The
tools behind each target and their versions are listed in `tools/README.rst`.
Python packages are pinned in `dv/requirements.txt`, and `.ci/run` installs
them and the eCPRI dissector.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Output against the Python model | bit-exact | bit-exact in every top-level test | `make test` |
| First sample of each frame against the model | 0 cycles | 0 cycles | `make test` (`test_bring_up`, `test_streams`) |
| Error power, py3gpp 100 MHz NR downlink at 12 dB backoff, 16-bit packing | 80 dB below the signal | 85.9 dB below, worst sample 0.50 LSB from float64 | `make test` (`test_nr_waveform`) |
| Both ports at line rate, 1,500-byte frames, eight uncompressed 122.88 Msps streams, arrivals jittered uniformly | 75 us of jitter, no on-time message discarded | 71.8 us of jitter (3 us kept clear of the late limit for queueing), none discarded, 0.643 beats per cycle per port | `make perf` |
| Peak buffer occupancy at that point | reported | 4,463 of 8,192 cells (279 KB) | `make perf` |
| RTL line and branch coverage, test plan cover points | 90%, all | 99.2% of lines, 98.0% of branches, 43 of 43 cover points | `make coverage` |
| Deliberate one-line faults | every one caught, at most two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| Formal proofs (free lists, sample FIFO, reorder) | proved | all proved, unbounded | `make formal` |
| Full-size synthesis, ASAP7 slow corner | 600 and 491.52 MHz | 461,386 cells; worst slack -152.9 ps (packet) and -280.4 ps (radio) before layout repair, a miss | `make synth` |
| Layout unit by unit, both corners | routed, no DRC, no negative slack | all routed with no DRC; 10 of 11 units meet, `bby_cellmgr` misses setup by 94.1 ps | `make pnr` |

The design is laid out unit by unit from one configuration and one SDC,
because it is far over 40,000 cells. Synthesis and layout details are in
`syn/README.rst`, and every miss and open item is in
`doc/known_issues.rst`.

## Documents

- `doc/interface.rst`: everything seen at the ports and registers.
- `doc/design.rst`: how the units share the work.
- `doc/design_review.rst`: the review of the plan and the test for each finding.
- `doc/known_issues.rst`: failing tests, missed targets and features not yet built.
- `sw/bby_regs.h`: register addresses and fields for software.
