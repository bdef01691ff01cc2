[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv rtl/lib/brg_fifo.sv rtl/lib/brg_fifo_ram.sv rtl/lib/brg_free_list.sv rtl/lib/brg_rr_arb.sv -f rtl/ingress/ingress.f ingress_dut.sv --top ingress_dut -G BUF_FLITS=8 -G NUM_PHANTOMS=2
read_slang rtl/pkg/brg_pkg.sv rtl/ingress/brg_rx_pkg.sv ingress_formal.sv --top ingress_formal -G BUF_FLITS=8 -G NUM_PHANTOMS=2 -G INVARIANTS=1
prep -top ingress_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
../ingress/ingress_dut.sv
../ingress/ingress_formal.sv
