dv/dup/tb_dup.sv
