# Line, branch and cover-property coverage on Verilator. Needs tools/cocotb.mk and the two
# top-level makefiles, and BUILD, UNITS, JOBS and SEED of the Makefile.

COV_OUT := $(BUILD)/coverage
COV_WAIVERS := dv/coverage_waivers.txt
COV_X1_DIR := $(BUILD)/test/x1_verilator
COV_X4_DIR := $(BUILD)/test/x4_verilator

COV_UNIT_RUNS = $(foreach unit,$(UNITS),$(addprefix $(unit)@,$(call unit_tests,$(unit))))
COV_UNIT_DATA = $(foreach run,$(COV_UNIT_RUNS),$(COV_OUT)/unit/$(subst @,/,$(run)).dat)
COV_X1_DATA = $(foreach module,$(X1_MODULES),$(COV_X1_DIR)/$(patsubst test_x1_%,%,$(module))/coverage.dat)
COV_X4_DATA = $(foreach module,$(X4_MODULES),$(COV_X4_DIR)/$(patsubst test_x4_%,%,$(module))/coverage.dat)
COV_SOURCES = $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh rtl/common/macro/*.sv dv/tb/* dv/env/*.py \
  dv/model/*.py dv/tests/test_*.py)

.PHONY: coverage coverage-top coverage-unit

coverage: coverage-unit coverage-top
	@python3 dv/scripts/summary.py $(COV_OUT)/results $(addprefix verilator/unit_,$(subst @,.,$(COV_UNIT_RUNS)))
	@python3 dv/scripts/rtl_coverage.py --waivers $(COV_WAIVERS) --out $(COV_OUT) \
	  --variant x1=rtl/ckb_iob_x1.f --variant x4=rtl/ckb_iob_x4.f \
	  $(addprefix --data unit=,$(COV_UNIT_DATA)) $(addprefix --data x1=,$(COV_X1_DATA)) \
	  $(addprefix --data x4=,$(COV_X4_DATA)) > $(COV_OUT)/rtl.txt; \
	  status=$$?; cat $(COV_OUT)/rtl.txt; exit $$status
	@python3 dv/scripts/coverage_summary.py --waivers $(COV_WAIVERS) $(COV_OUT)/cocotb.yml \
	  $(COV_X1_DATA:coverage.dat=coverage.yml) $(COV_X4_DATA:coverage.dat=coverage.yml) \
	  > $(COV_OUT)/cocotb.txt; status=$$?; cat $(COV_OUT)/cocotb.txt; exit $$status

# TOP LEVEL
# The Verilator runs of make test leave their counts; they are run again only when missing or
# older than a source.
coverage-top:
	@stale=$$(for data in $(COV_X1_DATA) $(COV_X4_DATA); do \
	  if [ ! -s $$data ] || [ -n "$$(find $(COV_SOURCES) -newer $$data | head -1)" ]; then \
	    echo $$data; fi; done); \
	if [ -n "$$stale" ]; then \
	  echo "coverage: running the top-level tests on Verilator"; \
	  mkdir -p $(BUILD)/test/verilator; \
	  $(MAKE) --no-print-directory -k -j$(JOBS) test-top-verilator VL_COVERAGE=1 || true; \
	else echo "coverage: top-level counts of make test are current"; fi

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
