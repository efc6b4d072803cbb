# Safety monitor top-level tests

TESTS += top_saf_scrub
.PHONY: test-top_saf_scrub
test-top_saf_scrub:
	@scripts/run_test.sh top_saf_scrub $(call top_run,SMALL,saf_scrub,41)

TESTS += top_saf_bus
.PHONY: test-top_saf_bus
test-top_saf_bus:
	@scripts/run_test.sh top_saf_bus $(call top_run,SMALL,saf_bus,42)

TESTS += top_saf_drain
.PHONY: test-top_saf_drain
test-top_saf_drain:
	@scripts/run_test.sh top_saf_drain $(call top_run,SMALL,saf_drain,43)

TESTS += top_saf_fields
.PHONY: test-top_saf_fields
test-top_saf_fields:
	@scripts/run_test.sh top_saf_fields $(call top_run,SMALL,saf_fields,44)

TESTS += top_saf_drain_busy
.PHONY: test-top_saf_drain_busy
test-top_saf_drain_busy:
	@scripts/run_test.sh top_saf_drain_busy $(call top_run,SMALL,saf_drain_busy,45)
