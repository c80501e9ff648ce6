vy_prescaler.sv
vy_menu.sv
