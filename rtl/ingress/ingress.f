rtl/ingress/brg_rx_pkg.sv
rtl/ingress/brg_ingress_slots.sv
rtl/ingress/brg_ingress_ack.sv
rtl/ingress/brg_ingress_mreq.sv
rtl/ingress/brg_ingress_buf.sv
rtl/ingress/brg_ingress_parse.sv
rtl/ingress/brg_ingress_pkt.sv
rtl/ingress/brg_ingress_link.sv
rtl/ingress/brg_ingress_evt.sv
rtl/ingress/brg_ingress.sv
