# Scratchpad tests

SPM_BUILD := $(BUILD)/spm

TESTS += spm_unit
.PHONY: test-spm_unit
test-spm_unit:
	@scripts/run_test.sh spm_unit bash -c "rm -rf $(SPM_BUILD)/unit && mkdir -p $(SPM_BUILD)/unit && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(SPM_BUILD)/unit --top-module mld_spm_tb \
	  -f rtl/common/common.f rtl/spm/mld_spm_bank.v rtl/spm/mld_spm_scrub.v rtl/spm/mld_spm.v \
	  dv/spm/mld_spm_chk.sv dv/spm/mld_spm_tb.sv > $(SPM_BUILD)/unit/build.log && \
	  $(SPM_BUILD)/unit/Vmld_spm_tb +verilator+rand+reset+2 +verilator+seed+7"

LINT_TOPS += mld_spm
