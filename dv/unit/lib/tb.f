rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_fifo_ram.sv
rtl/lib/brg_rr_arb.sv
rtl/lib/brg_free_list.sv
dv/unit/lib/tb_fifo_check.sv
dv/unit/lib/tb_free_list_check.sv
dv/unit/lib/tb_rr_arb_check.sv
dv/unit/lib/tb_brg_lib.sv
