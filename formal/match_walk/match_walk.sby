[options]
mode bmc
depth 47

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_1p.sv rtl/lib/brg_ram_2p.sv rtl/lib/brg_fifo.sv rtl/lib/brg_fifo_ram.sv rtl/lib/brg_free_list.sv rtl/lib/brg_rr_arb.sv -f rtl/match/match.f match_dut.sv --top match_dut
read_slang rtl/pkg/brg_pkg.sv match_formal.sv --top match_formal -G WALK_PROOF=1
prep -top match_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
../match/match_dut.sv
../match/match_formal.sv
