# Directed cases from random seeds, group e
$(eval $(call top_test,rand_dw_staging_odd_taps,SMALL,rand_dw_staging_odd_taps,81))
$(eval $(call top_test,rand_pool_pad_band,SMALL,rand_pool_pad_band,82))
