+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_src_pkg.sv
../../../rtl/bby_src_history.sv
../../../rtl/bby_src_sched.sv
../../../rtl/bby_src_route.sv
../../../rtl/bby_src_multiply.sv
../../../rtl/bby_src_reduce.sv
../../../rtl/bby_src_engine.sv
../../../rtl/bby_src.sv
