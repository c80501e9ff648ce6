vy_jet_out_rho.sv
vy_jet_out.sv
