dv/formal/bind/bnt_dup_once_check.sv
