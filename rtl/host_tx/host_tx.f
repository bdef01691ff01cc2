rtl/host_tx/brg_host_tx_pkg.sv
rtl/host_tx/brg_host_tx_front.sv
rtl/host_tx/brg_host_tx_queue.sv
rtl/host_tx/brg_host_tx_engine.sv
rtl/host_tx/brg_host_tx_merge.sv
rtl/host_tx/brg_host_tx_dispatch.sv
rtl/host_tx/brg_host_tx_events.sv
rtl/host_tx/brg_host_tx.sv
