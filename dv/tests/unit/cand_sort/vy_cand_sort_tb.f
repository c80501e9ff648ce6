-F ../../../../rtl/vy_common.f
-F ../../../../rtl/clus/vy_cand_sort.f
../../../cover/vy_cand_sort_cover.sv
