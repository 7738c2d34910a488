# Line, branch and cover-property coverage on Verilator. Needs tools/cocotb.mk, the top-level
# makefiles of the bridge and the home node, and BUILD, UNITS, JOBS and SEED of the Makefile.

COV_OUT := $(BUILD)/coverage
COV_WAIVERS := dv/coverage_waivers.txt
COV_X1_DIR := $(BUILD)/test/x1_verilator
COV_X4_DIR := $(BUILD)/test/x4_verilator
COV_HN_DIR := $(BUILD)/test/hn_verilator
COV_HN_SYS_DIR := $(BUILD)/test/hn_sys_verilator

# $(call cov_unit_runs,UNITS) and $(call cov_unit_data,UNITS,OUT)
cov_unit_runs = $(foreach unit,$(1),$(addprefix $(unit)@,$(call unit_tests,$(unit))))
cov_unit_data = $(foreach run,$(call cov_unit_runs,$(1)),$(2)/unit/$(subst @,/,$(run)).dat)
COV_UNIT_RUNS = $(call cov_unit_runs,$(UNITS))
COV_UNIT_DATA = $(call cov_unit_data,$(UNITS),$(COV_OUT))
COV_X1_DATA = $(foreach module,$(X1_MODULES),$(COV_X1_DIR)/$(patsubst test_x1_%,%,$(module))/coverage.dat)
COV_X4_DATA = $(foreach module,$(X4_MODULES),$(COV_X4_DIR)/$(patsubst test_x4_%,%,$(module))/coverage.dat)
COV_HN_TOP_DATA = $(foreach module,$(HN_MODULES),$(COV_HN_DIR)/$(patsubst test_hn_%,%,$(module))/coverage.dat)
COV_HN_SYS_DATA = $(foreach module,$(HN_SYS_MODULES),$(COV_HN_SYS_DIR)/$(patsubst test_hn_sys_%,%,$(module))/coverage.dat)
COV_HN_DATA = $(COV_HN_TOP_DATA) $(COV_HN_SYS_DATA)
COV_SOURCES = $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh rtl/common/macro/*.sv dv/tb/* dv/env/*.py \
  dv/model/*.py dv/tests/test_*.py)

COV_TOP_GROUPS := x1 x4 hn hn-sys

.PHONY: coverage coverage-top coverage-unit coverage-hn

coverage: coverage-unit coverage-top
	@python3 dv/scripts/summary.py $(COV_OUT)/results $(addprefix verilator/unit_,$(subst @,.,$(COV_UNIT_RUNS)))
	@python3 dv/scripts/rtl_coverage.py --waivers $(COV_WAIVERS) --out $(COV_OUT) \
	  --variant x1=rtl/ckb_iob_x1.f --variant x4=rtl/ckb_iob_x4.f --variant hn=rtl/ckb_hn.f \
	  $(addprefix --data unit=,$(COV_UNIT_DATA)) $(addprefix --data x1=,$(COV_X1_DATA)) \
	  $(addprefix --data x4=,$(COV_X4_DATA)) $(addprefix --data hn=,$(COV_HN_DATA)) > $(COV_OUT)/rtl.txt; \
	  status=$$?; cat $(COV_OUT)/rtl.txt; exit $$status
	@python3 dv/scripts/coverage_summary.py --waivers $(COV_WAIVERS) $(COV_OUT)/cocotb.yml \
	  $(COV_X1_DATA:coverage.dat=coverage.yml) $(COV_X4_DATA:coverage.dat=coverage.yml) \
	  > $(COV_OUT)/cocotb.txt; status=$$?; cat $(COV_OUT)/cocotb.txt; exit $$status

# TOP LEVEL
# The Verilator runs of make test leave their counts. A group of top-level tests is run again only
# when one of its counts is missing or older than a source.
COV_GROUP_DATA_x1 = $(COV_X1_DATA)
COV_GROUP_DATA_x4 = $(COV_X4_DATA)
COV_GROUP_DATA_hn = $(COV_HN_TOP_DATA)
COV_GROUP_DATA_hn-sys = $(COV_HN_SYS_DATA)
COV_TOP_VARS = COCOTB_SIM=verilator VL_COVERAGE=1 X1_OUT=$(COV_X1_DIR) X4_OUT=$(COV_X4_DIR) \
  HN_OUT=$(COV_HN_DIR) HN_SYS_OUT=$(COV_HN_SYS_DIR) X1_RESULTS=$(BUILD)/test/verilator \
  X4_RESULTS=$(BUILD)/test/verilator HN_RESULTS=$(BUILD)/test/verilator \
  HN_SYS_RESULTS=$(BUILD)/test/verilator

# $(call cov_top,GROUPS)
cov_top = stale=; \
  $(foreach group,$(1),for data in $(COV_GROUP_DATA_$(group)); do \
    if [ ! -s $$data ] || [ -n "$$(find $(COV_SOURCES) -newer $$data | head -1)" ]; then \
      stale="$$stale $(group)"; break; fi; done;) \
  if [ -n "$$stale" ]; then \
    echo "coverage: running the top-level tests of$$stale on Verilator"; \
    mkdir -p $(BUILD)/test/verilator; \
    $(MAKE) --no-print-directory -k -j$(JOBS) $$(for group in $$stale; do echo test-top-$$group; done) \
      $(COV_TOP_VARS) || true; \
  else echo "coverage: top-level counts of make test are current"; fi

coverage-top:
	@$(call cov_top,$(COV_TOP_GROUPS))

# HOME NODE ALONE
# The home node's figures of make coverage, from its top-level and system tests and its own unit
# testbenches only, in a folder of its own.
COV_HN_OUT := $(BUILD)/coverage_hn
COV_HN_UNITS := $(filter hn_%,$(UNITS))

coverage-hn:
	@$(MAKE) --no-print-directory coverage-unit COV_OUT=$(COV_HN_OUT) UNITS="$(COV_HN_UNITS)"
	@$(call cov_top,hn hn-sys)
	@python3 dv/scripts/summary.py $(COV_HN_OUT)/results \
	  $(addprefix verilator/unit_,$(subst @,.,$(call cov_unit_runs,$(COV_HN_UNITS))))
	@python3 dv/scripts/rtl_coverage.py --waivers $(COV_WAIVERS) --out $(COV_HN_OUT) \
	  --variant hn=rtl/ckb_hn.f $(addprefix --data unit=,$(call cov_unit_data,$(COV_HN_UNITS),$(COV_HN_OUT))) \
	  $(addprefix --data hn=,$(COV_HN_DATA)) > $(COV_HN_OUT)/rtl.txt; \
	  status=$$?; cat $(COV_HN_OUT)/rtl.txt; exit $$status

# UNIT TESTBENCHES
coverage-unit:
	@rm -rf $(COV_OUT)
	@mkdir -p $(COV_OUT)/results/verilator
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix covbuild-,$(UNITS)) || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix covrun-,$(COV_UNIT_RUNS)) || true

covbuild-%:
	@mkdir -p $(COV_OUT)/unit/$*
	@$(VERILATOR) --binary --timing --assert --output-split-cfuncs 1000 --output-groups 0 --build-jobs 2 \
	  $(VL_COVERAGE_FLAGS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_$* -Mdir $(COV_OUT)/unit/$*/model -o Vtb +incdir+rtl/common \
	  -f dv/unit/$*/files.f > $(COV_OUT)/unit/$*/build.log 2>&1 || \
	  { tail -20 $(COV_OUT)/unit/$*/build.log; exit 1; }

cov_unit = $(firstword $(subst @, ,$(1)))
cov_test = $(lastword $(subst @, ,$(1)))
cov_run = $(COV_OUT)/unit/$(call cov_unit,$(1))/$(call cov_test,$(1))
cov_result = $(COV_OUT)/results/verilator/unit_$(subst @,.,$(1))

covrun-%:
	@$(COV_OUT)/unit/$(call cov_unit,$*)/model/Vtb +test=$(call cov_test,$*) +verilator+seed+$(SEED) \
	  $(call vl_coverage_file,$(call cov_run,$*).dat) > $(call cov_run,$*).log 2>&1 && \
	  echo "PASS unit_$(subst @,.,$*)" > $(call cov_result,$*).result || \
	  { tail -20 $(call cov_run,$*).log; echo "FAIL unit_$(subst @,.,$*)" > $(call cov_result,$*).result; }
