rtl/cws_pkg.sv
rtl/cws_div_barrier_release.sv
rtl/cws_div_barrier_elect.sv
rtl/cws_div_barrier.sv
dv/unit/div_barrier/cws_barrier_ref_pkg.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/div_barrier/tb_div_barrier.sv
