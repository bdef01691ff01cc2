-f rtl/brg.f
dv/csr/tb_csr.sv
