+incdir+../../rtl
../../rtl/bby_pkg.sv
../../rtl/bby_sync_bit.sv
../../rtl/bby_cdc_gray.sv
../../rtl/bby_cdc_fifo.sv
../cdc_fifo/bby_cdc_fifo_formal.sv
