rtl/ingress/brg_rx_pkg.sv
rtl/ingress/brg_ingress_buf.sv
rtl/ingress/brg_ingress.sv
