# Empty bands, short K and single rows
$(eval $(call top_test,rand_conv_empty_band,SMALL,rand_conv_empty_band,1028))
$(eval $(call top_test,rand_dump_short_k_fatal,SMALL,rand_dump_short_k_fatal,1016))
$(eval $(call top_test,rand_dw_e4m3_one_row,SMALL,rand_dw_e4m3_one_row,1009))
