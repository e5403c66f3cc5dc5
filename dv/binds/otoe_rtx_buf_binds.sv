// Checker binds of the retransmission buffer

`ifndef OTOE_BIND_RTX_PARK_REACHABLE
`define OTOE_BIND_RTX_PARK_REACHABLE 0
`endif

bind otoe_rtx_buf otoe_rtx_buf_chk #(
    .SESSIONS(SESSIONS),
    .CELLS   (CELLS),
    .SID_W   (SID_W),
    .CID_W   (CID_W),
    .CCNT_W  (CCNT_W),
    .FC_W    (FC_W),
    .ACC_W   (ACC_W),
    .META_W  (META_W),
    .PARK_REACHABLE(`OTOE_BIND_RTX_PARK_REACHABLE)
) u_chk (.*);

bind otoe_rtx_writer otoe_rtx_writer_chk #(
    .FC_W    (FC_W),
    .SESSIONS(SESSIONS),
    .SID_W   (SID_W),
    .CID_W   (CID_W),
    .META_W  (META_W)
) u_writer_chk (.*);

bind otoe_rtx_room otoe_rtx_room_chk #(
    .SESSIONS(SESSIONS),
    .CELLS   (CELLS),
    .SID_W   (SID_W),
    .CCNT_W  (CCNT_W),
    .FC_W    (FC_W)
) u_room_chk (.*);

bind otoe_rtx_index otoe_rtx_index_chk #(
    .SESSIONS(SESSIONS),
    .GROUPS  (GROUPS),
    .SID_W   (SID_W),
    .GID_W   (GID_W),
    .GCNT_W  (GCNT_W)
) u_index_chk (.*);
