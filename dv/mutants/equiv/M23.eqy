# The reset value of check_multiple_q only shows in the cycle after reset, when
# check_packing_q is still 16-bit and block_float hides it. Those nets stay
# unmatched so that one partition holds both reset values.
[gold]
read_slang --top bby_rx_parse_header @GOLD@/bby_pkg.sv @GOLD@/bby_rx_parse_header.sv
prep -top bby_rx_parse_header

[gate]
read_slang --top bby_rx_parse_header @GATE@/bby_pkg.sv @GATE@/bby_rx_parse_header.sv
prep -top bby_rx_parse_header

[match bby_rx_parse_header]
gold-nomatch check_multiple_q
gate-nomatch check_multiple_q
gold-nomatch check_packing_q
gate-nomatch check_packing_q
gold-nomatch block_float
gate-nomatch block_float
gold-nomatch packing_bad
gate-nomatch packing_bad

[strategy induction]
use sat
depth 5
