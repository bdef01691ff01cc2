rtl/adapt/brg_adapt.sv
