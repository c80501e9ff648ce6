vy_cand_sort.sv
