+incdir+../../../rtl
../../../rtl/bby_pkg.sv
../../../rtl/bby_unpack_pkg.sv
../../../rtl/bby_arbiter.sv
../../../rtl/bby_fifo.sv
../../../rtl/bby_unpack_queue.sv
../../../rtl/bby_unpack_read.sv
../../../rtl/bby_unpack_decode.sv
../../../rtl/bby_unpack_engine.sv
../../../rtl/bby_unpack_merge.sv
../../../rtl/bby_unpack_carry.sv
../../../rtl/bby_unpack.sv
