[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv rtl/lib/brg_fifo.sv rtl/lib/brg_fifo_ram.sv rtl/lib/brg_free_list.sv rtl/lib/brg_rr_arb.sv -f rtl/ingress/ingress.f ingress_dut.sv --top ingress_dut
read_slang rtl/pkg/brg_pkg.sv rtl/ingress/brg_rx_pkg.sv ingress_formal.sv --top ingress_formal
prep -top ingress_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
ingress_dut.sv
ingress_formal.sv
