# Reorder at full size (8 streams, 64 slots), descriptor RAM returning any data
# prove: k-induction of depth 10, unbounded
# cover: reachability of a freed tracked slot, a duplicate and back-to-back
# operations of one stream, depth 16

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bby_reorder_formal bby_pkg.sv bby_ram_sp_free.sv bby_reorder.sv bby_reorder_formal.sv
prep -top bby_reorder_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
bby_ram_sp_free.sv
../../rtl/bby_reorder.sv
bby_reorder_formal.sv
