rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_1p.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
rtl/lib/brg_free_list.sv
rtl/csr/brg_csr.sv
rtl/top/brg_top.sv
