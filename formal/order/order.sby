[options]
mode bmc
depth 75

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions rtl/pkg/brg_pkg.sv rtl/lib/brg_ram_2p.sv -f rtl/ord_tbl/ord_tbl.f order_dut.sv --top order_dut
read_slang rtl/pkg/brg_pkg.sv order_formal.sv --top order_formal
prep -top order_formal
flatten
memory_map
opt -full
splitcells
splitnets
opt_clean

[files]
rtl ../../rtl
order_dut.sv
order_formal.sv
