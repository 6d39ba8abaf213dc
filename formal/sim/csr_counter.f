+incdir+../../rtl
../../rtl/bby_pkg.sv
../../rtl/bby_csr_counter.sv
../../rtl/bby_csr_counters.sv
../csr_counter/bby_csr_counters_formal.sv
