rtl/match/brg_match_pkg.sv
rtl/match/brg_mpost_walk.sv
rtl/match/brg_mpost.sv
rtl/match/brg_munexp.sv
rtl/match/brg_mctl_ctx.sv
rtl/match/brg_mctl_issue.sv
rtl/match/brg_mctl_write.sv
rtl/match/brg_mctl_purge.sv
rtl/match/brg_mctl_decide.sv
rtl/match/brg_mctl.sv
rtl/match/brg_match.sv
