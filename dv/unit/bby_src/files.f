../../../rtl/bby_pkg.sv
../../../rtl/bby_src_history.sv
../../../rtl/bby_src_sched.sv
../../../rtl/bby_src_engine.sv
../../../rtl/bby_src.sv
