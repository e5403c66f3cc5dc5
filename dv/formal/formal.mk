# SymbiYosys proofs at 4 sessions and 16 cells, two tasks at a time
FORMAL_PROOFS := sess_table_fwd sess_table_rel sess_table_wait fp_decide_credit sess_exec_credit \
                 rtx_writer_commit rtx_writer_reach rtx_index_rows rtx_room_counts rtx_room_reach \
                 rtx_room_bound fp_slot_own fp_outcome_bound fp_slot_reach

.PHONY: formal
formal:
	@bash dv/formal/run_formal.sh $(FORMAL_PROOFS)
