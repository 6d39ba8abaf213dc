+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_sync_bit.sv
../../../rtl/bby_sync_reset.sv
../../../rtl/bby_timebase.sv
../../../rtl/bby_src_pkg.sv
../../../rtl/bby_src_history.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_src_sched.sv
../../../rtl/bby_src_route.sv
../../../rtl/bby_src_multiply.sv
../../../rtl/bby_src_reduce.sv
../../../rtl/bby_src_engine.sv
../../../rtl/bby_src.sv
../../../rtl/bby_align_cadence.sv
../../../rtl/bby_align_gain.sv
../../../rtl/bby_align_search.sv
../../../rtl/bby_align_credit.sv
../../../rtl/bby_align_stream.sv
../../../rtl/bby_align_switch.sv
../../../rtl/bby_align.sv
tb_radio.sv
