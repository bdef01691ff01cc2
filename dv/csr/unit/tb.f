rtl/pkg/brg_pkg.sv
rtl/lib/brg_ram_2p.sv
rtl/lib/brg_fifo.sv
rtl/lib/brg_rr_arb.sv
rtl/csr/brg_csr_lane.sv
rtl/csr/brg_csr_ctx.sv
rtl/csr/brg_csr.sv
dv/csr/unit/tb_csr_unit.sv
