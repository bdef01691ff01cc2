[options]
mode bmc
depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv rtl/lib/brg_fifo.sv rtl/lib/brg_fifo_ram.sv rtl/lib/brg_free_list.sv rtl/lib/brg_rr_arb.sv -f rtl/ingress/ingress.f credit_dut.sv --top credit_dut
read_slang rtl/pkg/brg_pkg.sv rtl/ingress/brg_rx_pkg.sv credit_formal.sv --top credit_formal
prep -top credit_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
credit_dut.sv
credit_formal.sv
