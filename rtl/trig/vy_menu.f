vy_prescaler.sv
vy_menu_jet_mht.sv
vy_menu.sv
