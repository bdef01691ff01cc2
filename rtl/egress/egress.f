rtl/egress/brg_egress_buf.sv
rtl/egress/brg_egress.sv
