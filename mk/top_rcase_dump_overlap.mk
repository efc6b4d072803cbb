# Overlapping dumps and raw depthwise output
$(eval $(call top_test,rand_dump_overlap_last_mtile,SMALL,rand_dump_overlap_last_mtile,1005))
$(eval $(call top_test,rand_dump_overlap_one_pass,SMALL,rand_dump_overlap_one_pass,1010))
$(eval $(call top_test,rand_dw_raw_kernel_3x1,SMALL,rand_dw_raw_kernel_3x1,1022))
