[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. otoe_rtx_room.v rtx_room_counts.sv --top rtx_room_counts
prep -top rtx_room_counts
flatten
memory_map
opt -fast
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rtx_meta.vh
../../rtl/otoe_rtx_room.v
rtx_room_counts.sv
