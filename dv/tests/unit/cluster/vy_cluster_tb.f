-F ../../../../rtl/vy_common.f
-F ../../../../rtl/clus/vy_cluster.f
../../../cover/vy_cluster_cover.sv
