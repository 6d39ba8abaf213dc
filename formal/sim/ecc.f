+incdir+../../rtl
../../rtl/bby_pkg.sv
../../rtl/bby_ecc_pkg.sv
../../rtl/bby_ecc_encode.sv
../../rtl/bby_ecc_decode.sv
../ecc/bby_ecc_formal.sv
