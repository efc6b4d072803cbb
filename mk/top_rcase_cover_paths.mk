# Directed cases for cover bins

# Stuck spare, then a first, second and third stuck column on the growing map
$(eval $(call top_test,rand_column_paths,SMALL,rand_column_paths,41))

# Lane mismatch on a one-tile GEMM and on its retry
$(eval $(call top_test,rand_lane_twice,SMALL,rand_lane_twice,42))

# Feature map height and width and output channels above 256
$(eval $(call top_test,rand_large_sizes,SMALL,rand_large_sizes,43))
