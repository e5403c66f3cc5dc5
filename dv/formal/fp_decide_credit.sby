[options]
mode prove
depth 1

[engines]
smtbmc --syn yices

[script]
read_slang -I. otoe_fp_decide.v fp_decide_credit.sv --top fp_decide_credit
prep -top fp_decide_credit
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_fp_decide.v
fp_decide_credit.sv
