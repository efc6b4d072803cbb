# Command unit

CMD_SRCS := rtl/cmd/mld_cmd_regs.v rtl/cmd/mld_cmd_fetch.v rtl/cmd/mld_cmd_div.v rtl/cmd/mld_cmd_val_dec.v rtl/cmd/mld_cmd_val.v rtl/cmd/mld_cmd_job.v \
            rtl/cmd/mld_cmd_plan_region.v rtl/cmd/mld_cmd_plan_load.v \
            rtl/cmd/mld_cmd_plan_issue.v rtl/cmd/mld_cmd_plan_store.v rtl/cmd/mld_cmd_plan.v rtl/cmd/mld_cmd.v
CMD_TB   := rtl/cmd/mld_cmd_chk_bind.sv dv/cmd/mld_cmd_tb.sv

# Build and run the unit testbench at one size: $(1) name, $(2) rows, $(3) data columns, $(4) KiB
define cmd_unit_run
rm -rf $(BUILD)/cmd/$(1) && mkdir -p $(BUILD)/cmd/$(1)/case && \
python3 dv/cmd/gen_cmd_cases.py $(2) $(3) $(4) $(BUILD)/cmd/$(1)/case && \
$(VERILATOR) $(VTBFLAGS) --Mdir $(BUILD)/cmd/$(1)/obj --top-module mld_cmd_tb \
  -GROWS=$(2) -GDCOLS=$(3) -GSPM_KIB=$(4) $(CMD_SRCS) $(CMD_TB) && \
$(BUILD)/cmd/$(1)/obj/Vmld_cmd_tb +verilator+rand+reset+2 +verilator+seed+$(5) +cases=$(BUILD)/cmd/$(1)/case
endef

TESTS += cmd_unit
.PHONY: test-cmd_unit
test-cmd_unit:
	@scripts/run_test.sh cmd_unit bash -c "$(call cmd_unit_run,full,32,32,512,17)"

TESTS += cmd_unit_small
.PHONY: test-cmd_unit_small
test-cmd_unit_small:
	@scripts/run_test.sh cmd_unit_small bash -c "$(call cmd_unit_run,small,8,8,64,23)"

LINT_TOPS += mld_cmd

TESTS += cmd_regs_header
.PHONY: test-cmd_regs_header
test-cmd_regs_header:
	@scripts/run_test.sh cmd_regs_header python3 dv/cmd/check_regs_header.py
