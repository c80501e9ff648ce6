vy_link_pkg.sv
vy_link_fifo.sv
vy_link_rx.sv
vy_link_lane.sv
vy_link_lock.sv
vy_link_store.sv
vy_aligner.sv
