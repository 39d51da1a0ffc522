formal/cws_lsu_split_sva_bind.sv
