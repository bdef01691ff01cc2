rtl/eject/brg_eject_engine.sv
rtl/eject/brg_eject.sv
