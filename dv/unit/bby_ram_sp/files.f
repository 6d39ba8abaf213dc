+incdir+../../../rtl
-F ../../../rtl/sim_macros.f
../../../rtl/bby_pkg.sv
../../../rtl/bby_ram_sp.sv
