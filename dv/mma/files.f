+incdir+dv/mma
dv/mma/cws_mma_ref_pkg.sv
dv/unit/cws_unit_tb_pkg.sv
dv/mma/tb_mma.sv
