rtl/cws_pkg.sv
rtl/cws_scoreboard.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/scoreboard/tb_scoreboard.sv
