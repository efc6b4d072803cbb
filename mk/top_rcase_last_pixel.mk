# Window output rows that hold their result

# Window output row that holds its result before the job
$(eval $(call top_test,rand_pool_last_pixel,SMALL,rand_pool_last_pixel,91))
$(eval $(call top_test,rand_pool_last_pixel_replay,SMALL,rand_pool_last_pixel_replay,2075))
