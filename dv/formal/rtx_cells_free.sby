[tasks]
cells16
cells4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
cells16: read_slang -I. ram_sp_flat.sv otoe_rtx_fifo.v otoe_rtx_writer.v otoe_rtx_room.v otoe_rtx_index.v otoe_ram_1r1w.v otoe_rtx_walker.v otoe_rtx_reader.v otoe_rtx_buf.v rtx_cells_free.sv --top rtx_cells_free
cells4: read_slang -I. ram_sp_flat.sv otoe_rtx_fifo.v otoe_rtx_writer.v otoe_rtx_room.v otoe_rtx_index.v otoe_ram_1r1w.v otoe_rtx_walker.v otoe_rtx_reader.v otoe_rtx_buf.v rtx_cells_free.sv --top rtx_cells_free -G CELLS=4
prep -top rtx_cells_free
cutpoint w:dut.do_alloc w:dut.do_end w:dut.wf_alloc_reg w:dut.wf_prev_reg w:dut.desc_wr_req w:dut.desc_row w:dut.drop_req w:dut.cq_first w:dut.cq_last w:dut.cq_cells w:dut.cq_session w:dut.walk_splice_req w:dut.walk_splice_first w:dut.walk_splice_last w:dut.walk_splice_cells w:dut.walk_desc_req w:dut.walk_desc_addr w:dut.walk_op_session w:dut.next_req w:dut.next_addr w:dut.lk_meta_valid w:dut.lk_meta_cell
opt_clean
flatten
memory_map
opt -fast
wreduce
opt -fast

[files]
../../rtl/otoe_defs.vh
../../rtl/otoe_rtx_meta.vh
../../rtl/otoe_rtx_fifo.v
../../rtl/otoe_rtx_writer.v
../../rtl/otoe_rtx_room.v
../../rtl/otoe_rtx_index.v
../../rtl/otoe_ram_1r1w.v
../../rtl/otoe_rtx_walker.v
../../rtl/otoe_rtx_reader.v
../../rtl/otoe_rtx_buf.v
ram_sp_flat.sv
rtx_cells_free.sv
