# Lint and elaboration of the shipped builds

TOP_F      := rtl/mld_top.f
FULL_G     := -GROWS=32 -GDCOLS=32 -GSPM_KIB=512 -GAW=40
SMALL_G    := -GROWS=8 -GDCOLS=8 -GSPM_KIB=64 -GAW=40

.PHONY: lint lint-verilator lint-slang elab
lint: lint-verilator lint-slang
	@echo "[lint] all builds clean"

# Run Verilator -Wall on both shipped builds
lint-verilator:
	@test -f $(TOP_F) || { echo "[lint] missing $(TOP_F)"; exit 1; }
	@echo "[lint] verilator full size"
	@$(VERILATOR) --lint-only $(VFLAGS) -f $(TOP_F) --top-module mld_top $(FULL_G)
	@echo "[lint] verilator reduced size"
	@$(VERILATOR) --lint-only $(VFLAGS) -f $(TOP_F) --top-module mld_top $(SMALL_G)

# Run slang on both shipped builds
lint-slang:
	@echo "[lint] slang full size"
	@slang -q --top mld_top -Irtl/include -f $(TOP_F) -G ROWS=32 -G DCOLS=32 -G SPM_KIB=512 -G AW=40
	@echo "[lint] slang reduced size"
	@slang -q --top mld_top -Irtl/include -f $(TOP_F) -G ROWS=8 -G DCOLS=8 -G SPM_KIB=64 -G AW=40

# Elaborate with Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@scripts/elab.sh $(BUILD)/elab

# Elaborate the full-size build too, outside CI because it takes about ten minutes
.PHONY: elab-full
elab-full:
	@mkdir -p $(BUILD)/elab
	@ELAB_SIZES="8:8:64 32:32:512" scripts/elab.sh $(BUILD)/elab
