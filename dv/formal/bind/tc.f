dv/formal/bind/bnt_tc_ctx_check.sv
