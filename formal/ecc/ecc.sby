# Encoder into decoder at full width (128 data bits, 9 check bits), free data, up to two
# flips at free positions
# prove: k-induction of depth 5, unbounded, given the syndrome relation of the linear task
# cover: a clean word, corrected data and check bits, an uncorrectable word and
# back-to-back words, depth 6
# linear: any word with any flips has the syndrome of its flips alone, abc pdr, unbounded

[tasks]
prove
cover
linear

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 6
linear: mode prove

[engines]
~linear: smtbmc bitwuzla
linear: abc pdr

[script]
~linear: read_slang -D FORMAL -D SYNTHESIS --top bby_ecc_formal bby_pkg.sv bby_ecc_pkg.sv bby_ecc_encode.sv bby_ecc_decode.sv bby_ecc_formal.sv
~linear: prep -top bby_ecc_formal
linear: read_slang -D FORMAL -D SYNTHESIS --top bby_ecc_linear_formal bby_pkg.sv bby_ecc_pkg.sv bby_ecc_encode.sv bby_ecc_decode.sv bby_ecc_linear_formal.sv
linear: prep -top bby_ecc_linear_formal

[files]
../../rtl/bby_assert.svh
../../rtl/bby_pkg.sv
../../rtl/bby_ecc_pkg.sv
../../rtl/bby_ecc_encode.sv
../../rtl/bby_ecc_decode.sv
bby_ecc_formal.sv
bby_ecc_linear_formal.sv
