+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_rx_parse_header.sv
../../../rtl/bby_rx_parse_pack.sv
../../../rtl/bby_rx_parse_release.sv
../../../rtl/bby_rx_parse.sv
