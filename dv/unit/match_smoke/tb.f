-f rtl/brg.f
+incdir+dv/unit/match_smoke
dv/unit/match_smoke/tb_match_smoke.sv
dv/cover/brg_cover_match.sv
