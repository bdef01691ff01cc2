rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
-f rtl/ord_tbl/ord_tbl.f
-f rtl/e2e/e2e.f
+incdir+dv/unit/e2e
dv/unit/e2e/tb_ord_tbl_check.sv
dv/unit/e2e/tb_e2e_check.sv
dv/unit/e2e/tb_e2e.sv
formal/sva/brg_ord_tbl_sva.sv
formal/sva/brg_e2e_class_sva.sv
