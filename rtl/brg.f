rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_1p.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
rtl/lib/brg_free_list.sv
-f rtl/host_tx/host_tx.f
-f rtl/ord_tbl/ord_tbl.f
-f rtl/adapt/adapt.f
-f rtl/egress/egress.f
-f rtl/ingress/ingress.f
-f rtl/e2e/e2e.f
-f rtl/eject/eject.f
-f rtl/match/match.f
rtl/csr/brg_csr_lane.sv
rtl/csr/brg_csr_ctx.sv
rtl/csr/brg_csr.sv
rtl/top/brg_top.sv
