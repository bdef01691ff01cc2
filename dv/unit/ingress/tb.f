rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
rtl/lib/brg_free_list.sv
-f rtl/ingress/ingress.f
-f rtl/eject/eject.f
+incdir+dv/unit/ingress
dv/unit/ingress/tb_brg_rx.sv
dv/cover/brg_cover_eject.sv
dv/cover/brg_cover_ingress.sv
formal/sva/brg_ingress_buf_sva.sv
formal/sva/brg_eject_sva.sv
formal/sva/brg_credit_sva.sv
