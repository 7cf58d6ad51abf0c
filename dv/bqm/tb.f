dv/bqm/tb_bqm.sv
