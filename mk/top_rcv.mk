# Recovery paths at both array sizes
$(eval $(call top_test,rcv_paths,SMALL,rcv_paths,40))
$(eval $(call top_test,rcv_paths_full,FULL,rcv_paths,40))
$(eval $(call top_test,conv_pad_pass,SMALL,conv_pad_pass,41))
$(eval $(call top_test,rcv_spare_bit5,SMALL,rcv_spare_bit5,42))
$(eval $(call top_test,rcv_spare_bit5_full,FULL,rcv_spare_bit5,42))
