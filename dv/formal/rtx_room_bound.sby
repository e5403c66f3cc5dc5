[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang rtx_room_bound.sv --top rtx_room_bound
prep -top rtx_room_bound
flatten
wreduce
opt -fast

[files]
rtx_room_bound.sv
