+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_csr_counter.sv
../../../rtl/bby_csr_counters.sv
../../../rtl/bby_csr_budget.sv
../../../rtl/bby_csr_enable_check.sv
../../../rtl/bby_csr_irq.sv
../../../rtl/bby_csr_coef.sv
../../../rtl/bby_csr_streams.sv
../../../rtl/bby_csr_switch.sv
../../../rtl/bby_csr_global.sv
../../../rtl/bby_csr_eaxc.sv
../../../rtl/bby_csr_ecc.sv
../../../rtl/bby_csr.sv
