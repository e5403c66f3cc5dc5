[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. otoe_ram_1r1w.v otoe_sess_table.v sess_table_fwd.sv --top sess_table_fwd
prep -top sess_table_fwd

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rec.vh
../../rtl/otoe_ram_1r1w.v
../../rtl/otoe_sess_table.v
sess_table_fwd.sv
