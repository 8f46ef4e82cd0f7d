+incdir+rtl/include
rtl/scoreboard/ceu_scoreboard_warp.v
rtl/scoreboard/ceu_scoreboard.v
