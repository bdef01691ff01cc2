dv/top/lint_waivers.vlt
-f rtl/brg.f
+incdir+dv/top
+incdir+dv/model
dv/model/brg_model_pkg.sv
dv/top/brg_top_if.sv
dv/top/brg_top_env_pkg.sv
dv/top/brg_top_tb.sv
dv/cover/brg_cover_top.sv
dv/cover/brg_cover_egress.sv
dv/cover/brg_cover_match.sv
dv/cover/brg_cover_eject.sv
dv/cover/brg_cover_ingress.sv
formal/sva/brg_host_tx_class_sva.sv
formal/sva/brg_e2e_class_sva.sv
