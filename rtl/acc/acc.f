rtl/acc/mld_acc_fadd.v
rtl/acc/mld_acc_wq.v
rtl/acc/mld_acc.v
