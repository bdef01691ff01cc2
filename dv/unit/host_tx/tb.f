rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
rtl/lib/brg_free_list.sv
-f rtl/host_tx/host_tx.f
+incdir+dv/unit/host_tx
dv/unit/host_tx/tb_host_tx.sv
formal/sva/brg_host_tx_class_sva.sv
