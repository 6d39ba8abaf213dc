# Counters at full width (48 bits, every stream, port and global counter), one tracked counter
# prove: k-induction of depth 4, unbounded
# cover: a read while the tracked counter's carry is pending, the latch returned after the
# low half has wrapped, reads of a global, an ECC_ZEROED and an ENTRIES_DROPPED counter, depth 16

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bby_csr_counters_formal bby_pkg.sv bby_csr_counter.sv bby_csr_counters.sv bby_csr_counters_formal.sv
prep -top bby_csr_counters_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
../../rtl/bby_csr_counter.sv
../../rtl/bby_csr_counters.sv
bby_csr_counters_formal.sv
