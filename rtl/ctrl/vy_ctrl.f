../pkg/vy_reg_pkg.sv
vy_ctrl_apb.sv
vy_ctrl_stage.sv
vy_ctrl_counters.sv
vy_ctrl.sv
