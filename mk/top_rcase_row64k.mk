# Window jobs with input rows of 64 KiB or more

# Pixel-run bands of every window operation, which fit only the full-size scratchpad, in make test-full
$(eval $(call top_test,row64k_maxpool_full,FULL,row64k_maxpool,6401))
$(eval $(call top_test,row64k_avgpool_full,FULL,row64k_avgpool,6402))
$(eval $(call top_test,row64k_dw_full,FULL,row64k_dw,6403))
$(eval $(call top_test,row64k_conv_full,FULL,row64k_conv,6404))

# Jobs of every kind with the window closed around their regions
$(eval $(call top_test,tight_windows,SMALL,tight_windows,6405))
$(eval $(call top_test,tight_windows_full,FULL,tight_windows,6405))
