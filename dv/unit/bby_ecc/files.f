+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_ecc_pkg.sv
../../../rtl/bby_ecc_decode.sv
