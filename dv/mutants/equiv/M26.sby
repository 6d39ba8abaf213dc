# The reset value of ctx_malformed_q is read only by an end token without a
# first token before it since reset, and the parser never sends one.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top bby_rx_parse_pack gate/bby_pkg.sv gate/bby_rx_parse_pack.sv
hierarchy -top bby_rx_parse_pack
proc
expose bby_rx_parse_pack/ctx_malformed_q bby_rx_parse_pack/ctx_fragmented_q bby_rx_parse_pack/ctx_hit_q bby_rx_parse_pack/ctx_packing_q bby_rx_parse_pack/ctx_bytes_q bby_rx_parse_pack/storing_q bby_rx_parse_pack/no_cell_q bby_rx_parse_pack/shift_bad_q bby_rx_parse_pack/remaining_q bby_rx_parse_pack/slot_q bby_rx_parse_pack/group_q bby_rx_parse_pack/length_q
rename bby_rx_parse_pack gate_pack
setattr -mod -unset top gate_pack
read_slang -D SYNTHESIS --top rx_parse_pack_miter gold/bby_pkg.sv gold/bby_ecc_pkg.sv gold/bby_ecc_encode.sv gold/bby_rx_parse_header.sv gold/bby_rx_parse_pack.sv gold/bby_rx_parse_release.sv gold/bby_rx_parse_inject.sv gold/bby_rx_parse.sv rx_parse_pack_miter.sv
hierarchy -top rx_parse_pack_miter
proc
flatten

[files]
gold/bby_assert.svh @GOLD@/bby_assert.svh
gold/bby_pkg.sv @GOLD@/bby_pkg.sv
gold/bby_ecc_pkg.sv @GOLD@/bby_ecc_pkg.sv
gold/bby_ecc_encode.sv @GOLD@/bby_ecc_encode.sv
gold/bby_rx_parse_inject.sv @GOLD@/bby_rx_parse_inject.sv
gold/bby_rx_parse_header.sv @GOLD@/bby_rx_parse_header.sv
gold/bby_rx_parse_pack.sv @GOLD@/bby_rx_parse_pack.sv
gold/bby_rx_parse_release.sv @GOLD@/bby_rx_parse_release.sv
gold/bby_rx_parse.sv @GOLD@/bby_rx_parse.sv
gate/bby_assert.svh @GATE@/bby_assert.svh
gate/bby_pkg.sv @GATE@/bby_pkg.sv
gate/bby_rx_parse_pack.sv @GATE@/bby_rx_parse_pack.sv
@HERE@/rx_parse_pack_miter.sv
