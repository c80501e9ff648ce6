vy_jet_out.sv
