+incdir+rtl/include
-f rtl/scoreboard/scoreboard.f
dv/unit/scoreboard/tb_ceu_scoreboard.sv
