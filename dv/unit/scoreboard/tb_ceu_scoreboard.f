+incdir+rtl/include
-f rtl/scoreboard/scoreboard.f
dv/chk/ceu_scoreboard_chk.sv
dv/unit/scoreboard/tb_ceu_scoreboard.sv
