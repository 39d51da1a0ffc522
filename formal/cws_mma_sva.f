formal/cws_mma_sva_bind.sv
