vy_jet_calib.sv
