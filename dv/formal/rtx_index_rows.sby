[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ram_1r1w_flat.sv otoe_rtx_index.v rtx_index_rows.sv --top rtx_index_rows
prep -top rtx_index_rows
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rtx_meta.vh
../../rtl/otoe_rtx_index.v
ram_1r1w_flat.sv
rtx_index_rows.sv
