dv/formal/bind/bnt_fifo_order_check.sv
dv/formal/bind/bnt_dup_once_check.sv
dv/formal/bind/bnt_fwd_own_check.sv
dv/formal/bind/bnt_tc_ctx_check.sv
