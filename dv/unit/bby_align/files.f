+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_sync_bit.sv
../../../rtl/bby_sync_reset.sv
../../../rtl/bby_timebase.sv
../../../rtl/bby_align_cadence.sv
../../../rtl/bby_align_gain.sv
../../../rtl/bby_align_search.sv
../../../rtl/bby_align_credit.sv
../../../rtl/bby_align_stream.sv
../../../rtl/bby_align_switch.sv
../../../rtl/bby_align.sv
tb_align.sv
