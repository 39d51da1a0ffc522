rtl/cws_pkg.sv
rtl/cws_scoreboard.sv
dv/unit/scoreboard/tb_scoreboard.sv
