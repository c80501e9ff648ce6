vy_jet_sort.sv
