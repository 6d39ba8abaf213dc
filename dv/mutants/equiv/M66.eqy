# drop_expired_o of the table feeds only the cover point c_timeout_drop, which
# synthesis leaves out. Both scripts check that the unit gives it no load, and
# the table is compared on every other output.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bby_reassembly --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram_256x128 @GOLD@/macros/fakeram7_2048x39.sv @GOLD@/macros/fakeram_256x128.sv @GOLD@/bby_pkg.sv @GOLD@/bby_fifo.sv @GOLD@/bby_ram_sp.sv @GOLD@/bby_reassembly_scan.sv @GOLD@/bby_reassembly_records.sv @GOLD@/bby_reassembly_free.sv @GOLD@/bby_reassembly_intake.sv @GOLD@/bby_reassembly_lookup.sv @GOLD@/bby_reassembly_table.sv @GOLD@/bby_reassembly_output.sv @GOLD@/bby_reassembly_length.sv @GOLD@/bby_reassembly.sv
hierarchy -top bby_reassembly
proc
select -assert-count 1 bby_reassembly/w:drop_expired %co1
rename bby_reassembly_table$bby_reassembly.u_table bby_reassembly_table
delete -port bby_reassembly_table/drop_expired_o
prep -top bby_reassembly_table

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bby_reassembly --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram_256x128 @GATE@/macros/fakeram7_2048x39.sv @GATE@/macros/fakeram_256x128.sv @GATE@/bby_pkg.sv @GATE@/bby_fifo.sv @GATE@/bby_ram_sp.sv @GATE@/bby_reassembly_scan.sv @GATE@/bby_reassembly_records.sv @GATE@/bby_reassembly_free.sv @GATE@/bby_reassembly_intake.sv @GATE@/bby_reassembly_lookup.sv @GATE@/bby_reassembly_table.sv @GATE@/bby_reassembly_output.sv @GATE@/bby_reassembly_length.sv @GATE@/bby_reassembly.sv
hierarchy -top bby_reassembly
proc
select -assert-count 1 bby_reassembly/w:drop_expired %co1
rename bby_reassembly_table$bby_reassembly.u_table bby_reassembly_table
delete -port bby_reassembly_table/drop_expired_o
prep -top bby_reassembly_table

[strategy sat]
use sat
depth 1
