rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_free_list.sv
rtl/lib/brg_rr_arb.sv
rtl/egress/brg_egress_buf.sv
rtl/egress/brg_egress.sv
rtl/adapt/brg_adapt.sv
dv/unit/egress/tb_brg_adapt_check.sv
dv/unit/egress/tb_brg_egress.sv
dv/cover/brg_cover_egress.sv
