dv/dup/tb_dup.sv
-f dv/formal/bind/dup.f
