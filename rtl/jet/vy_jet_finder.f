vy_window_rowdelay.sv
vy_window.sv
vy_local_max_peak.sv
vy_local_max.sv
vy_jet_rho_term.sv
vy_jet_finder.sv
