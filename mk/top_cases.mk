# Top-level review cases: watchdog, bus errors, forced faults

TOP_TB_SV += dv/top/mld_top_cases_force.sv
$(TOP_SMALL) $(TOP_FULL) $(TOP_SMALL_WIN): dv/top/mld_top_cases_force.sv dv/top/mld_top_cases.svh

$(eval $(call top_test,watchdog,SMALL,watchdog,40))
$(eval $(call top_test,nan_b,SMALL,nan_b,41))
$(eval $(call top_test,wr_decerr,SMALL,wr_decerr,42))
$(eval $(call top_test,weight_stuck,SMALL,weight_stuck,43))
$(eval $(call top_test,weight_stuck_one_pass,SMALL,weight_stuck_one_pass,47))
$(eval $(call top_test,acc_dbe,SMALL,acc_dbe,44))
$(eval $(call top_test,column_window,SMALL,column_window,45))
$(eval $(call top_test,shadow_window,SMALL,shadow_window,46))
