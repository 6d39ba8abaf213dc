# Free lists at full size (8,192 cells, six return sources), one tracked cell
# prove: k-induction of depth 3, unbounded
# cover: reachability of the tracked cell's places, depth 20

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bby_cellmgr_free_formal bby_pkg.sv bby_arbiter.sv bby_cellmgr_free.sv bby_cellmgr_free_formal.sv
prep -top bby_cellmgr_free_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
../../rtl/bby_arbiter.sv
../../rtl/bby_cellmgr_free.sv
bby_cellmgr_free_formal.sv
