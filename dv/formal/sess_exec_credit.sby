[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I. otoe_exec_rx.v otoe_exec_conn.v otoe_exec_cc.v otoe_exec_rtt.v otoe_exec_sack.v otoe_sess_exec.v sess_exec_credit.sv --top sess_exec_credit
prep -top sess_exec_credit
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rec.vh
../../rtl/otoe_exec_rx.v
../../rtl/otoe_exec_conn.v
../../rtl/otoe_exec_cc.v
../../rtl/otoe_exec_rtt.v
../../rtl/otoe_exec_sack.v
../../rtl/otoe_sess_exec.v
sess_exec_credit.sv
