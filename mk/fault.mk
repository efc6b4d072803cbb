# Stuck-at campaign on one PE

TESTS += fault_smoke
.PHONY: test-fault_smoke
test-fault_smoke:
	@scripts/run_test.sh fault_smoke dv/fault/run_fault.sh smoke

# Every collapsed fault on all workloads, outside CI (about 10 minutes on 2 cores)
.PHONY: faults
faults:
	@dv/fault/run_fault.sh full
