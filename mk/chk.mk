# Accumulator and checker

TESTS += chk_unit
.PHONY: test-chk_unit
test-chk_unit:
	@scripts/run_test.sh chk_unit dv/chk/run_unit.sh 8 1

TESTS += chk_full
.PHONY: test-chk_full
test-chk_full:
	@scripts/run_test.sh chk_full dv/chk/run_unit.sh 32 2

TESTS += acc_unit
.PHONY: test-acc_unit
test-acc_unit:
	@scripts/run_test.sh acc_unit dv/acc/run_unit.sh 8 1

LINT_TOPS += mld_acc mld_chk

# Time one FP column check lane at the slow corner
.PHONY: syn-chk_lane
syn-chk_lane:
	@syn/syn_unit.sh mld_chk_lane rtl/chk/chk_lane.f 2500
