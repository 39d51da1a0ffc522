formal/cws_sva_bind.sv
