rtl/e2e/brg_e2e_track.sv
rtl/e2e/brg_e2e_coal.sv
rtl/e2e/brg_e2e.sv
