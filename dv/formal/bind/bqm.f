dv/formal/bind/bnt_fifo_order_check.sv
