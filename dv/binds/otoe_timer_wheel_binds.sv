// Checker binds of the timer wheel

bind otoe_timer_wheel otoe_timer_wheel_chk #(.SESSIONS(SESSIONS)) u_chk (.*);
