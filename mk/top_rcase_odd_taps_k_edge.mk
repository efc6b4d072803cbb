# Odd tap counts, padding bands and the BF16 K limit
$(eval $(call top_test,rand_dw_staging_odd_taps,SMALL,rand_dw_staging_odd_taps,81))
$(eval $(call top_test,rand_pool_pad_band,SMALL,rand_pool_pad_band,82))

# E5M2 by BF16 GEMMs at the BF16 K limit, one with a read error, and past it
$(eval $(call top_test,rand_bf16_k_edge,SMALL,rand_bf16_k_edge,83))
$(eval $(call top_test,rand_bf16_k_edge_full,FULL,rand_bf16_k_edge,1506))
