# Directed cases from random seeds, group e
$(eval $(call top_test,rand_dw_staging_align,SMALL,rand_dw_staging_align,81))
