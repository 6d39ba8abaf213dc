+incdir+../../../rtl
-F ../../../rtl/sim_macros.f
../../../rtl/bby_pkg.sv
../../../rtl/bby_ecc_pkg.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_ram_sp.sv
../../../rtl/bby_ecc_decode.sv
../../../rtl/bby_ecc_encode.sv
../../../rtl/bby_cellmgr_link.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_cellmgr_group.sv
../../../rtl/bby_cellmgr_free.sv
../../../rtl/bby_cellmgr_read.sv
../../../rtl/bby_cellmgr.sv
