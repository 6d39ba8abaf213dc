+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_airtime.sv
../../../rtl/bby_window_rate.sv
../../../rtl/bby_window.sv
