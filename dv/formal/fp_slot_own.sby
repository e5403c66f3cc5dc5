[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. otoe_ram_1r1w.v otoe_fp_reader.v otoe_tpl_store.v otoe_fp_beat.v otoe_fp_decide.v otoe_tx_out.v otoe_fast_path.v fp_slot_own.sv --top fp_slot_own --blackboxed-module otoe_tpl_store --blackboxed-module otoe_fp_reader --blackboxed-module otoe_fp_beat
delete t:otoe_tpl_store t:otoe_fp_reader t:otoe_fp_beat
prep -top fp_slot_own
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq
flatten
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_csum.vh
../../rtl/otoe_ram_1r1w.v
../../rtl/otoe_fp_reader.v
../../rtl/otoe_tpl_store.v
../../rtl/otoe_fp_beat.v
../../rtl/otoe_fp_decide.v
../../rtl/otoe_tx_out.v
../../rtl/otoe_fast_path.v
fp_slot_own.sv
