-F vy_cluster.f
-F vy_cand_sort.f
