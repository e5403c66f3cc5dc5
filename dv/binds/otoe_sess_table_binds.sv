// Checker binds of the session table

bind otoe_sess_table otoe_sess_table_chk #(.SESSIONS(SESSIONS)) u_chk (.*);
