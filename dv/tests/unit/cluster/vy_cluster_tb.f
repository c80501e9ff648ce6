-F ../../../../rtl/vy_common.f
-F ../../../../rtl/clus/vy_cluster.f
