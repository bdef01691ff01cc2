rtl/ord_tbl/brg_ord_tbl_flags.sv
rtl/ord_tbl/brg_ord_tbl.sv
