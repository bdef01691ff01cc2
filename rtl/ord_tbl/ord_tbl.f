rtl/ord_tbl/brg_ord_tbl.sv
