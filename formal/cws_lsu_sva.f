formal/cws_lsu_sva_bind.sv
