# Gate-level simulation of the reduced unit netlists

GLS_UNITS := $(shell awk '!/^\#/ && NF {print $$1}' syn/gls/units.txt)

# Run every unit and the top level, outside the regression because the larger
# ones take minutes, then give pass or fail per run. A run without a summary
# or without its reset check counts as a failure.
.PHONY: gls gls-top $(addprefix gls-,$(GLS_UNITS))
gls:
	@rm -f $(addsuffix /summary.txt,$(addprefix $(BUILD)/gls/,$(GLS_UNITS) top))
	@$(MAKE) --no-print-directory -k $(addprefix gls-,$(GLS_UNITS)) gls-top; status=$$?; \
	  for unit in $(GLS_UNITS) top; do \
	    line=$$(cat $(BUILD)/gls/$$unit/summary.txt 2> /dev/null || echo "unit=$$unit result=fail reason=\"not run\""); \
	    result=fail; \
	    if echo "$$line" | grep -q "result=pass" && ! echo "$$line" | grep -q 'reset="not run"'; then result=pass; fi; \
	    [ "$$result" = "pass" ] || status=1; \
	    printf '%-14s %s\n' "$$unit" "$$result"; \
	    echo "  $$line"; \
	  done; \
	  exit $$status

$(addprefix gls-,$(GLS_UNITS)): gls-%:
	@syn/gls/gls_unit.sh $*

# Run top_smoke_2x2 on the top level with every unit as its netlist
gls-top:
	@syn/gls/gls_top.sh smoke_2x2 11

# Run the two common units in the regression, as each takes about a minute
TESTS += gls_common_secded gls_common_fifo
.PHONY: test-gls_common_secded test-gls_common_fifo
test-gls_common_secded test-gls_common_fifo: test-gls_%:
	@scripts/run_test.sh gls_$* syn/gls/gls_unit.sh $*
