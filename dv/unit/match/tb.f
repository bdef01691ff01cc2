-f rtl/brg.f
dv/unit/match/brg_match_harness.sv
dv/model/match_model.sv
+incdir+dv/unit/match
dv/unit/match/tb_match.sv
