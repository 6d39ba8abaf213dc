# head_gap_q is reloaded from head_gap_d in every cycle and read only while
# empty_q is low, which it is not from reset until the first write. Two
# copies of the first stream of the aligner, with the parameters the aligner
# gives every stream, are compared on their outputs and on every flop but
# that one, which is compared only where it can be read.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --keep-hierarchy --top bby_align gate/bby_pkg.sv gate/bby_arbiter.sv gate/bby_fifo.sv gate/bby_sync_bit.sv gate/bby_sync_reset.sv gate/bby_timebase.sv gate/bby_align_cadence.sv gate/bby_align_gain.sv gate/bby_align_search.sv gate/bby_align_credit.sv gate/bby_align_stream.sv gate/bby_align_switch.sv gate/bby_align.sv align_gap_view.sv
hierarchy -top bby_align
rename bby_align_stream$bby_align.g_stream[0].u_stream bby_align_stream
hierarchy -top bby_align_stream
proc
flatten
memory_map
select -assert-count 1 w:head_gap_q
expose -dff w:* w:head_gap_q %d
expose w:u_fault_view.seen_o
rename bby_align_stream gate
design -stash gate_side
read_slang -D SYNTHESIS --keep-hierarchy --top bby_align gold/bby_pkg.sv gold/bby_arbiter.sv gold/bby_fifo.sv gold/bby_sync_bit.sv gold/bby_sync_reset.sv gold/bby_timebase.sv gold/bby_align_cadence.sv gold/bby_align_gain.sv gold/bby_align_search.sv gold/bby_align_credit.sv gold/bby_align_stream.sv gold/bby_align_switch.sv gold/bby_align.sv align_gap_view.sv
hierarchy -top bby_align
rename bby_align_stream$bby_align.g_stream[0].u_stream bby_align_stream
hierarchy -top bby_align_stream
proc
flatten
memory_map
select -assert-count 1 w:head_gap_q
expose -dff w:* w:head_gap_q %d
expose w:u_fault_view.seen_o
rename bby_align_stream gold
design -copy-from gate_side gate
miter -equiv -flatten gold gate miter
read_slang state_miter.sv
hierarchy -top state_miter
proc
flatten
setundef -undriven -anyseq

[files]
gold/bby_assert.svh @GOLD@/bby_assert.svh
gold/bby_pkg.sv @GOLD@/bby_pkg.sv
gold/bby_arbiter.sv @GOLD@/bby_arbiter.sv
gold/bby_fifo.sv @GOLD@/bby_fifo.sv
gold/bby_sync_bit.sv @GOLD@/bby_sync_bit.sv
gold/bby_sync_reset.sv @GOLD@/bby_sync_reset.sv
gold/bby_timebase.sv @GOLD@/bby_timebase.sv
gold/bby_align_cadence.sv @GOLD@/bby_align_cadence.sv
gold/bby_align_gain.sv @GOLD@/bby_align_gain.sv
gold/bby_align_search.sv @GOLD@/bby_align_search.sv
gold/bby_align_credit.sv @GOLD@/bby_align_credit.sv
gold/bby_align_stream.sv @GOLD@/bby_align_stream.sv
gold/bby_align_switch.sv @GOLD@/bby_align_switch.sv
gold/bby_align.sv @GOLD@/bby_align.sv
gate/bby_assert.svh @GATE@/bby_assert.svh
gate/bby_pkg.sv @GATE@/bby_pkg.sv
gate/bby_arbiter.sv @GATE@/bby_arbiter.sv
gate/bby_fifo.sv @GATE@/bby_fifo.sv
gate/bby_sync_bit.sv @GATE@/bby_sync_bit.sv
gate/bby_sync_reset.sv @GATE@/bby_sync_reset.sv
gate/bby_timebase.sv @GATE@/bby_timebase.sv
gate/bby_align_cadence.sv @GATE@/bby_align_cadence.sv
gate/bby_align_gain.sv @GATE@/bby_align_gain.sv
gate/bby_align_search.sv @GATE@/bby_align_search.sv
gate/bby_align_credit.sv @GATE@/bby_align_credit.sv
gate/bby_align_stream.sv @GATE@/bby_align_stream.sv
gate/bby_align_switch.sv @GATE@/bby_align_switch.sv
gate/bby_align.sv @GATE@/bby_align.sv
@HERE@/align_gap_view.sv
@HERE@/state_miter.sv
