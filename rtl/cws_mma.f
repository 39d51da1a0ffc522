rtl/cws_pkg.sv
rtl/mma/cws_mma_pkg.sv
rtl/mma/cws_mma_accept.sv
rtl/mma/cws_mma_seq.sv
rtl/mma/cws_mma_dot.sv
rtl/mma/cws_mma_result.sv
rtl/mma/cws_mma_apb_regs.sv
rtl/mma/cws_mma.sv
