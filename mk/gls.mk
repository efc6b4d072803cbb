# Gate-level simulation of the reduced unit netlists

GLS_UNITS := $(shell awk '!/^\#/ && NF {print $$1}' syn/gls/units.txt)

# Run every unit, outside the regression because the larger ones take minutes
.PHONY: gls $(addprefix gls-,$(GLS_UNITS))
gls:
	@$(MAKE) --no-print-directory -k $(addprefix gls-,$(GLS_UNITS)); status=$$?; \
	  cat $(BUILD)/gls/*/summary.txt; exit $$status

$(addprefix gls-,$(GLS_UNITS)): gls-%:
	@syn/gls/gls_unit.sh $*

# Run the two common units in the regression, as each takes about a minute
TESTS += gls_common_secded gls_common_fifo
.PHONY: test-gls_common_secded test-gls_common_fifo
test-gls_common_secded test-gls_common_fifo: test-gls_%:
	@scripts/run_test.sh gls_$* syn/gls/gls_unit.sh $*
