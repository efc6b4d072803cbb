# Gate-level simulation of the reduced unit netlists, outside the regression

GLS_UNITS := $(shell awk '!/^\#/ && NF {print $$1}' syn/gls/units.txt)

.PHONY: gls $(addprefix gls-,$(GLS_UNITS))
gls:
	@$(MAKE) --no-print-directory -k $(addprefix gls-,$(GLS_UNITS)); \
	  cat $(BUILD)/gls/*/summary.txt

$(addprefix gls-,$(GLS_UNITS)): gls-%:
	@syn/gls/gls_unit.sh $*
