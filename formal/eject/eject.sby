[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv rtl/lib/brg_fifo.sv rtl/lib/brg_fifo_ram.sv rtl/lib/brg_free_list.sv rtl/lib/brg_rr_arb.sv rtl/ingress/brg_rx_pkg.sv -f rtl/eject/eject.f eject_dut.sv --top eject_dut
read_slang rtl/pkg/brg_pkg.sv rtl/ingress/brg_rx_pkg.sv eject_formal.sv --top eject_formal
prep -top eject_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
eject_dut.sv
eject_formal.sv
