+incdir+../../../rtl
-F ../../../rtl/sim_macros.f
../../../rtl/bby_pkg.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_ram_sp.sv
../../../rtl/bby_reassembly_scan.sv
../../../rtl/bby_reassembly_records.sv
../../../rtl/bby_reassembly_free.sv
../../../rtl/bby_reassembly_intake.sv
../../../rtl/bby_reassembly_lookup.sv
../../../rtl/bby_reassembly_table.sv
../../../rtl/bby_reassembly_output.sv
../../../rtl/bby_reassembly_length.sv
../../../rtl/bby_reassembly.sv
