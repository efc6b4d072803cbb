# Depthwise staging, empty bands and stuck columns

# Depthwise jobs whose staging base is not 64-byte aligned
$(eval $(call top_test,rand_dw_staging_align,SMALL,rand_dw_staging_align,1003))

# Convolutions with an M-tile whose input rows all lie in the padding
$(eval $(call top_test,rand_conv_band_in_padding,SMALL,rand_conv_band_in_padding,1020))

# A stuck column found while one column is committed
$(eval $(call top_test,rand_stuck_second_column,SMALL,rand_stuck_second_column,1003))

# A stuck bit below the FP check threshold on a tile issued before the commit
$(eval $(call top_test,rand_stuck_below_threshold_in_flight,SMALL,rand_stuck_below_threshold_in_flight,1103))
