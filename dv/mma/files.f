dv/mma/cws_mma_ref_pkg.sv
