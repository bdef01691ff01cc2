-f rtl/brg.f
formal/sva/brg_match_sva.sv
dv/unit/match/brg_match_harness.sv
dv/model/match_model.sv
+incdir+dv/unit/match
dv/unit/match/tb_match.sv
dv/cover/brg_cover_match.sv
