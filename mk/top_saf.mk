# Safety monitor top-level tests

TESTS += top_saf_scrub
.PHONY: test-top_saf_scrub
test-top_saf_scrub:
	@scripts/run_test.sh top_saf_scrub $(call top_run,SMALL,saf_scrub,41)
