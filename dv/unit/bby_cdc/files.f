+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_sync_bit.sv
../../../rtl/bby_sync_reset.sv
../../../rtl/bby_timebase.sv
../../../rtl/bby_cdc_gray.sv
../../../rtl/bby_cdc_hold.sv
../../../rtl/bby_cdc_fifo.sv
../../../rtl/bby_cdc_event.sv
../../../rtl/bby_cdc.sv
tb_cdc.sv
