+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_airtime.sv
../../../rtl/bby_playout_decide.sv
../../../rtl/bby_playout_gate.sv
../../../rtl/bby_playout_result.sv
../../../rtl/bby_playout_rate.sv
../../../rtl/bby_playout.sv
