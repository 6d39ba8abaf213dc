# eaxc_write_q is loaded in the check state of every access and read only in
# the hold and answer states that follow it. Two whole register blocks are
# compared on their outputs and on every flop but that one, which is compared
# only where it can be read, and the comparison is inductive in one step.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top bby_csr gate/bby_pkg.sv gate/bby_csr_counter.sv gate/bby_csr_counters.sv gate/bby_csr_budget.sv gate/bby_csr_enable_check.sv gate/bby_csr_irq.sv gate/bby_csr_coef.sv gate/bby_csr_streams.sv gate/bby_csr_switch.sv gate/bby_csr_global.sv gate/bby_csr_eaxc.sv gate/bby_csr_ecc.sv gate/bby_csr.sv csr_write_view.sv
hierarchy -top bby_csr
proc
flatten
memory_map
select -assert-count 1 w:eaxc_write_q
expose -dff w:* w:eaxc_write_q %d
expose w:u_fault_view.seen_o
rename bby_csr gate
design -stash gate_side
read_slang -D SYNTHESIS --top bby_csr gold/bby_pkg.sv gold/bby_csr_counter.sv gold/bby_csr_counters.sv gold/bby_csr_budget.sv gold/bby_csr_enable_check.sv gold/bby_csr_irq.sv gold/bby_csr_coef.sv gold/bby_csr_streams.sv gold/bby_csr_switch.sv gold/bby_csr_global.sv gold/bby_csr_eaxc.sv gold/bby_csr_ecc.sv gold/bby_csr.sv csr_write_view.sv
hierarchy -top bby_csr
proc
flatten
memory_map
select -assert-count 1 w:eaxc_write_q
expose -dff w:* w:eaxc_write_q %d
expose w:u_fault_view.seen_o
rename bby_csr gold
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
gold/bby_csr_counter.sv @GOLD@/bby_csr_counter.sv
gold/bby_csr_counters.sv @GOLD@/bby_csr_counters.sv
gold/bby_csr_budget.sv @GOLD@/bby_csr_budget.sv
gold/bby_csr_enable_check.sv @GOLD@/bby_csr_enable_check.sv
gold/bby_csr_irq.sv @GOLD@/bby_csr_irq.sv
gold/bby_csr_coef.sv @GOLD@/bby_csr_coef.sv
gold/bby_csr_streams.sv @GOLD@/bby_csr_streams.sv
gold/bby_csr_switch.sv @GOLD@/bby_csr_switch.sv
gold/bby_csr_global.sv @GOLD@/bby_csr_global.sv
gold/bby_csr_eaxc.sv @GOLD@/bby_csr_eaxc.sv
gold/bby_csr_ecc.sv @GOLD@/bby_csr_ecc.sv
gold/bby_csr.sv @GOLD@/bby_csr.sv
gate/bby_assert.svh @GATE@/bby_assert.svh
gate/bby_pkg.sv @GATE@/bby_pkg.sv
gate/bby_csr_counter.sv @GATE@/bby_csr_counter.sv
gate/bby_csr_counters.sv @GATE@/bby_csr_counters.sv
gate/bby_csr_budget.sv @GATE@/bby_csr_budget.sv
gate/bby_csr_enable_check.sv @GATE@/bby_csr_enable_check.sv
gate/bby_csr_irq.sv @GATE@/bby_csr_irq.sv
gate/bby_csr_coef.sv @GATE@/bby_csr_coef.sv
gate/bby_csr_streams.sv @GATE@/bby_csr_streams.sv
gate/bby_csr_switch.sv @GATE@/bby_csr_switch.sv
gate/bby_csr_global.sv @GATE@/bby_csr_global.sv
gate/bby_csr_eaxc.sv @GATE@/bby_csr_eaxc.sv
gate/bby_csr_ecc.sv @GATE@/bby_csr_ecc.sv
gate/bby_csr.sv @GATE@/bby_csr.sv
@HERE@/csr_write_view.sv
@HERE@/state_miter.sv
