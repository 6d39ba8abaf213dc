# Encoder into decoder at full width (128 data bits, 9 check bits), up to two flips at free
# positions, data free except under a flip of a data bit
# prove: k-induction of depth 5, unbounded
# cover: a clean word, corrected data and check bits, an uncorrectable word and
# back-to-back words, depth 6

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bby_ecc_formal bby_pkg.sv bby_ecc_pkg.sv bby_ecc_encode.sv bby_ecc_decode.sv bby_ecc_formal.sv
prep -top bby_ecc_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
../../rtl/bby_ecc_pkg.sv
../../rtl/bby_ecc_encode.sv
../../rtl/bby_ecc_decode.sv
bby_ecc_formal.sv
