# Random top-level job stream

N    ?= 40
SEED ?= 1

# Run one seed of any length, for example make test-random SEED=7 N=60
.PHONY: test-random
test-random:
	@scripts/run_test.sh top_random_$(SEED)_$(N) bash -c '$(MAKE) --no-print-directory $(TOP_SMALL) && \
	  $(TOP_SMALL) +test=random +seed=$(SEED) +jobs=$(N) +verilator+rand+reset+2 +verilator+seed+$(SEED)'

# Run seeds FIRST to LAST from one build, PAR at a time, for example make test-random-sweep FIRST=1 LAST=64
FIRST         ?= 1
LAST          ?= $(FIRST)
SIZE          ?= small
PAR           ?= $(shell nproc)
SWEEP_TIMEOUT ?= 3600
SWEEP_BINARY   = $(if $(filter full,$(SIZE)),$(TOP_FULL),$(TOP_SMALL))

.PHONY: test-random-sweep
test-random-sweep:
	@case "$(SIZE)" in small|full) ;; *) echo "[sweep] SIZE must be small or full"; exit 1 ;; esac
	@$(MAKE) --no-print-directory $(SWEEP_BINARY)
	@python3 scripts/random_sweep.py $(SWEEP_BINARY) $(FIRST) $(LAST) --jobs $(N) --par $(PAR) \
	  --timeout $(SWEEP_TIMEOUT) --out $(BUILD)/sweep/$(SIZE)

# Short seeds in the regression
define top_random_test
TESTS += top_random_$(1)
.PHONY: test-top_random_$(1)
test-top_random_$(1):
	@scripts/run_test.sh top_random_$(1) bash -c '$$(MAKE) --no-print-directory $$(TOP_SMALL) && \
	  $$(TOP_SMALL) +test=random +seed=$(1) +jobs=$(2) +verilator+rand+reset+2 +verilator+seed+$(1)'
endef

$(eval $(call top_random_test,101,12))
$(eval $(call top_random_test,102,12))
$(eval $(call top_random_test,103,12))

# Eight 20-job seeds, fixed before they were first run
$(foreach seed,301 302 303 304 305 306 307 308,$(eval $(call top_random_test,$(seed),20)))

# Convolution shapes from failing seeds, beside variants without the suspected feature
$(eval $(call top_test,random_conv_pad,SMALL,random_conv_pad,1))

# Depthwise, pooling, write error and dump cases from failing seeds, each beside a variant
$(eval $(call top_test,random_cases,SMALL,random_cases,1))
