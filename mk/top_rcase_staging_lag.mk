# Store staging beats behind the banks

# Pooling jobs of seeds 6416 and 6437 after committed columns, whose short store bursts follow beats through the banks
$(eval $(call top_test,rand_staging_lag_pool,SMALL,rand_staging_lag_pool,1))
