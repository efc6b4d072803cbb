# Window stream and window sums

TESTS += feed_win
.PHONY: test-feed_win
test-feed_win:
	@scripts/run_test.sh feed_win python3 dv/feed/run_feed_win.py 1 reduced full
