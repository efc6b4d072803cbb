# Array unit

PEA_SRCS := $(shell cat rtl/pea/pea.f)
PEA_BUILD := $(BUILD)/pea
PEA_CHK := rtl/pea/mld_pea_chk.sv
PEA_SIMFLAGS := +verilator+rand+reset+2 +verilator+seed+17

# PE numerics against softfloat, narrow and wide PE
TESTS += pea_pe
.PHONY: test-pea_pe
test-pea_pe:
	@scripts/run_test.sh pea_pe bash -c "rm -rf $(PEA_BUILD)/pe && mkdir -p $(PEA_BUILD)/pe && \
	  python3 dv/pea/gen_pe.py --out $(PEA_BUILD)/pe --count 40000 --seed 5 && \
	  $(VERILATOR) $(VTBFLAGS) --Mdir $(PEA_BUILD)/pe --top-module mld_pea_pe_tb \
	  dv/pea/mld_pea_tb_pkg.sv $(PEA_SRCS) dv/pea/mld_pea_pe_tb.sv && \
	  $(PEA_BUILD)/pe/Vmld_pea_pe_tb $(PEA_SIMFLAGS) +vecdir=$(PEA_BUILD)/pe"

LINT_TOPS += mld_pea mld_pe_narrow mld_pe_wide

# Whole array at the reduced size, every format, remap select and buffer switch
TESTS += pea_unit
.PHONY: test-pea_unit
test-pea_unit:
	@scripts/run_test.sh pea_unit bash -c "rm -rf $(PEA_BUILD)/r8 && mkdir -p $(PEA_BUILD)/r8 && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r8/array.prog --rows 8 --dcols 8 --passes 60 --seed 3 && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r8/checkrows.prog --rows 8 --dcols 8 --passes 16 --seed 4 --check-rows && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r8/hazard_early.prog --passes 8 --seed 3 --hazard early && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r8/hazard_late.prog --passes 8 --seed 3 --hazard late && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r8/hazard_check.prog --passes 8 --seed 5 --check-rows --hazard check && \
	  $(VERILATOR) $(VTBFLAGS) -fno-inline --Mdir $(PEA_BUILD)/r8 --top-module mld_pea_tb -GROWS=8 -GDCOLS=8 \
	  dv/pea/mld_pea_tb_pkg.sv $(PEA_SRCS) $(PEA_CHK) dv/pea/mld_pea_tb.sv && \
	  dv/pea/run_unit.sh $(PEA_BUILD)/r8/Vmld_pea_tb $(PEA_BUILD)/r8 $(PEA_SIMFLAGS)"

# Full-depth columns (32 rows, 6 columns), outside the regression because of its build time
.PHONY: test-pea_full
test-pea_full:
	@scripts/run_test.sh pea_full bash -c "rm -rf $(PEA_BUILD)/r32 && mkdir -p $(PEA_BUILD)/r32 && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r32/array.prog --rows 32 --dcols 3 --passes 24 --seed 9 && \
	  python3 dv/pea/gen_array.py --out $(PEA_BUILD)/r32/checkrows.prog --rows 32 --dcols 3 --passes 24 --seed 12 \
	    --check-rows --max-rows 40 && \
	  $(VERILATOR) $(VTBFLAGS) -fno-inline --Mdir $(PEA_BUILD)/r32 --top-module mld_pea_tb -GROWS=32 -GDCOLS=3 \
	  dv/pea/mld_pea_tb_pkg.sv $(PEA_SRCS) $(PEA_CHK) dv/pea/mld_pea_tb.sv && \
	  $(PEA_BUILD)/r32/Vmld_pea_tb $(PEA_SIMFLAGS) +prog=$(PEA_BUILD)/r32/array.prog | tee $(PEA_BUILD)/r32/array.log && \
	  grep -q '^TEST PASSED' $(PEA_BUILD)/r32/array.log && \
	  $(PEA_BUILD)/r32/Vmld_pea_tb $(PEA_SIMFLAGS) +prog=$(PEA_BUILD)/r32/checkrows.prog"
