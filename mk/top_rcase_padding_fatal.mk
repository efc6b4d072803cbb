# Padding columns and bands, short dumps and fatal ends
$(eval $(call top_test,rand_stuck_pad_column,SMALL,rand_stuck_pad_column,1012))
$(eval $(call top_test,rand_dump_int8_short_k,SMALL,rand_dump_int8_short_k,1015))
$(eval $(call top_test,rand_fatal_released_beside,SMALL,rand_fatal_released_beside,1013))
$(eval $(call top_test,rand_band_in_padding,SMALL,rand_band_in_padding,1008))
