vy_jet_sort_row.sv
vy_jet_sort_merge.sv
vy_jet_sort.sv
