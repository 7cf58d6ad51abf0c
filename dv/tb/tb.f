dv/tb/tb_if.sv
dv/tb/tb_ptp_if.sv
dv/tb/tb_clock_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_env.sv
dv/tb/tb_ptp_pkg.sv
dv/tb/tb_clock_pkg.sv
dv/tb/tb_clock_gm_pkg.sv
dv/tb/tb_clock_net_pkg.sv
dv/tb/tb_quad_pkg.sv
dv/tb/tb_core_clock.sv
+incdir+dv/tests/cases
dv/tests/cases/tb_tests_pkg.sv
dv/tb/tb_node.sv
dv/tb/tb_ring_node.sv
dv/tb/tb_ring.sv
dv/tb/tb_clock_lan.sv
dv/tb/tb_quad_wire.sv
dv/tb/tb_quad_link.sv
dv/tb/tb_quad.sv
dv/tb/tb_clock_probe.sv
dv/model/bnt_model_ptp.c
dv/model/bnt_model_sup.c
-f dv/formal/bind/node.f
-f dv/cover/node.f
