dv/cover/bnt_node_cover.sv
dv/cover/bnt_ptp_cover.sv
dv/cover/bnt_sup_cover.sv
dv/cover/bnt_bmca_cmp_cover.sv
