+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_ecc_pkg.sv
../../../rtl/bby_ecc_encode.sv
../../../rtl/bby_rx_parse_header.sv
../../../rtl/bby_rx_parse_pack.sv
../../../rtl/bby_rx_parse_release.sv
../../../rtl/bby_rx_parse_inject.sv
../../../rtl/bby_rx_parse.sv
tb_rx_parse_pair.sv
