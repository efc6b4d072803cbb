# Passing tiles beside a witness run

# Passing tile beside a third-column witness run on the same column
$(eval $(call top_test,rand_third_column_beside,SMALL,rand_third_column_beside,3136))
$(eval $(call top_test,rand_second_column_beside,SMALL,rand_second_column_beside,3136))
