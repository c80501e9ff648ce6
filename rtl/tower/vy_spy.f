vy_spy.sv
