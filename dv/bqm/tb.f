dv/bqm/tb_bqm.sv
-f dv/formal/bind/bqm.f
