# Sample FIFO at four words with three-stage synchronizers, both clocks free
# prove: abc pdr, unbounded
# cover: reachability of a full FIFO, a flushed word and a wrapped count, depth 40

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top bby_cdc_fifo_formal bby_pkg.sv bby_sync_bit.sv bby_cdc_gray.sv bby_cdc_fifo.sv bby_cdc_fifo_formal.sv
prep -top bby_cdc_fifo_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
../../rtl/bby_sync_bit.sv
../../rtl/bby_cdc_gray.sv
../../rtl/bby_cdc_fifo.sv
bby_cdc_fifo_formal.sv
