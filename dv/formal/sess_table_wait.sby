[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I. otoe_ram_1r1w.v otoe_sess_table.v sess_table_wait.sv --top sess_table_wait
prep -top sess_table_wait
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rec.vh
../../rtl/otoe_ram_1r1w.v
../../rtl/otoe_sess_table.v
sess_table_wait.sv
