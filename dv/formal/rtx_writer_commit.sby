[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. otoe_rtx_fifo.v otoe_rtx_writer.v rtx_writer_commit.sv --top rtx_writer_commit
prep -top rtx_writer_commit
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rtx_meta.vh
../../rtl/otoe_rtx_fifo.v
../../rtl/otoe_rtx_writer.v
rtx_writer_commit.sv
