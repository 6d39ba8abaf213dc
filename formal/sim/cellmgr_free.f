+incdir+../../rtl
../../rtl/bby_pkg.sv
../../rtl/bby_arbiter.sv
../../rtl/bby_cellmgr_free.sv
../cellmgr_free/bby_cellmgr_free_formal.sv
