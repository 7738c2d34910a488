# Caulker-IOB build and check targets. Tool commands live in tools/.

include tools/tools.mk
include tools/cocotb.mk
X1_FILES := dv/tb/x1_sim.f
include dv/tests/x1.mk
X4_FILES := dv/tb/x4_sim.f
include dv/tests/x4.mk
include syn/synth.mk
include syn/pnr.mk
include tools/equiv.mk
include syn/equiv.mk
include tools/gates.mk
include dv/gates.mk
include syn/hn.mk
HN_FILES := dv/tb/hn_sim.f
include dv/tests/hn.mk
include dv/tests/hn_sys.mk

BUILD := build
VARIANTS := x1 x4
UNITS := $(notdir $(wildcard dv/unit/*))
SEED ?= 1
JOBS ?= $(shell nproc)

include dv/coverage.mk

.PHONY: all lint test elab model mutants formal compile-hn compile-x1 compile-x4 test-unit test-sw \
  test-sw-hn test-py test-top test-top-verilator clean

all: lint test elab

# File list and top of each design that is linted and checked
design_files = $(if $(filter hn,$(1)),rtl/ckb_hn.f,rtl/ckb_iob_$(1).f)
design_top = $(if $(filter hn,$(1)),ckb_hn,ckb_iob_$(1))

# LINT
# The home node is checked at its default four agents.
lint: $(addprefix lint-,$(VARIANTS) hn)

lint-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall lint/verilator.vlt -f $(call design_files,$*) -f rtl/macro_models.f \
	  --top-module $(call design_top,$*) > $(BUILD)/lint/verilator_$*.log 2>&1 || \
	  { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	slang --lint-only -f $(call design_files,$*) -f rtl/macro_models.f --top $(call design_top,$*) \
	  > $(BUILD)/lint/slang_$*.log 2>&1 || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/lint/slang_$*.log || \
	  { cat $(BUILD)/lint/slang_$*.log; exit 1; }

# ELABORATION CHECK
elab: $(addprefix elab-,$(VARIANTS) hn)

elab-%:
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(call design_files,$*),$(call design_top,$*),$(BUILD)/elab/$*.log) || \
	  { cat $(BUILD)/elab/$*.log; exit 1; }

# TESTS
test:
	@rm -rf $(BUILD)/test
	@mkdir -p $(BUILD)/test/verilator
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-unit test-py test-sw test-sw-hn test-top \
	  test-top-verilator || true
	@python3 dv/scripts/summary.py $(BUILD)/test $(addprefix unit_,$(UNITS)) python_models \
	  register_header hn_register_header $(addprefix top_hn_,$(patsubst test_hn_%,%,$(HN_MODULES))) \
	  $(addprefix verilator/top_hn_,$(patsubst test_hn_%,%,$(HN_MODULES))) \
	  $(addprefix top_hn_sys_,$(patsubst test_hn_sys_%,%,$(HN_SYS_MODULES))) \
	  $(addprefix verilator/top_hn_sys_,$(patsubst test_hn_sys_%,%,$(HN_SYS_MODULES))) \
	  $(addprefix top_x1_,$(patsubst test_x1_%,%,$(X1_MODULES))) \
	  $(addprefix top_x4_,$(patsubst test_x4_%,%,$(X4_MODULES))) \
	  $(addprefix verilator/top_x1_,$(patsubst test_x1_%,%,$(X1_MODULES))) \
	  $(addprefix verilator/top_x4_,$(patsubst test_x4_%,%,$(X4_MODULES)))

# A unit whose folder lists tests in tests.txt runs each of them; the others run their default test.
unit_tests = $(if $(wildcard dv/unit/$(1)/tests.txt),$(shell cat dv/unit/$(1)/tests.txt),main)
# The design under test, which starts from a random state, is ckb_<unit> unless dut.txt names another.
unit_dut = $(if $(wildcard dv/unit/$(1)/dut.txt),$(shell cat dv/unit/$(1)/dut.txt),ckb_$(1))
unit_runs = $(foreach test,$(call unit_tests,$(1)),unitrun-$(1)@$(test))

test-unit: $(foreach unit,$(UNITS),$(call unit_runs,$(unit)))

.SECONDEXPANSION:
unit-%: $$(call unit_runs,$$*)
	@true

unitrun-%:
	@mkdir -p $(BUILD)/test
	$(eval unit := $(firstword $(subst @, ,$*)))
	$(eval test := $(lastword $(subst @, ,$*)))
	@$(call sim_unit,dv/unit/$(unit)/files.f,tb_$(unit),$(SEED),$(BUILD)/test/unit_$(unit).$(test).log,$(call unit_dut,$(unit)),+test=$(test)) && \
	  echo "PASS unit_$(unit).$(test)" > $(BUILD)/test/unit_$(unit).$(test).result || \
	  { tail -30 $(BUILD)/test/unit_$(unit).$(test).log; \
	    echo "FAIL unit_$(unit).$(test)" > $(BUILD)/test/unit_$(unit).$(test).result; }

compile-unit-%:
	@mkdir -p $(BUILD)/compile
	@$(call sim_compile,dv/unit/$*/files.f,tb_$*,$(BUILD)/compile/unit_$*.log) || \
	  { tail -20 $(BUILD)/compile/unit_$*.log; exit 1; }

compile-x1:
	@mkdir -p $(BUILD)/compile
	@$(call sim_compile,$(X1_FILES) $(X1_HARNESS),tb_x1,$(BUILD)/compile/x1.log) || \
	  { tail -20 $(BUILD)/compile/x1.log; exit 1; }

compile-hn:
	@mkdir -p $(BUILD)/compile
	@$(call sim_compile,$(HN_FILES) $(HN_HARNESS),tb_hn,$(BUILD)/compile/hn.log) || \
	  { tail -20 $(BUILD)/compile/hn.log; exit 1; }

compile-x4:
	@mkdir -p $(BUILD)/compile
	@$(call sim_compile,$(X4_FILES) $(X4_HARNESS),tb_x4,$(BUILD)/compile/x4.log) || \
	  { tail -20 $(BUILD)/compile/x4.log; exit 1; }

# MUTANTS
# A home-node unit joins once its own tests pass.
MUTANT_UNITS ?= fe wr rd fab safety regs ctrl port_arb hn_trk hn_sf hn_arb hn_mem hn_regs hn_port \
  hn_safety hn_lock
mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

test-py:
	@mkdir -p $(BUILD)/test
	@python3 -m pytest -q dv/model > $(BUILD)/test/pytest.log 2>&1 && \
	  echo "PASS python_models" > $(BUILD)/test/python_models.result || \
	  { tail -30 $(BUILD)/test/pytest.log; echo "FAIL python_models" > $(BUILD)/test/python_models.result; }

test-sw:
	@mkdir -p $(BUILD)/test/sw
	@{ python3 dv/scripts/gen_reg_table.py rtl/pkg/ckb_pkg.sv $(BUILD)/test/sw/ckb_pkg_table.h && \
	  gcc -O2 -Wall -Werror -Isw/include -I$(BUILD)/test/sw sw/test/regs_offsets.c \
	    -o $(BUILD)/test/sw/regs_offsets && $(BUILD)/test/sw/regs_offsets; } > $(BUILD)/test/sw.log 2>&1 && \
	  echo "PASS register_header" > $(BUILD)/test/register_header.result || \
	  { tail -30 $(BUILD)/test/sw.log; echo "FAIL register_header" > $(BUILD)/test/register_header.result; }

# The register header of the home node against its register package
test-sw-hn:
	@mkdir -p $(BUILD)/test/sw_hn
	@{ python3 dv/scripts/gen_reg_table.py --profile hn --context rtl/pkg/ckb_pkg.sv rtl/hn/ckb_hn_pkg.sv \
	    rtl/hn/ckb_hn_regs_pkg.sv $(BUILD)/test/sw_hn/ckb_hn_pkg_table.h && \
	  gcc -O2 -Wall -Werror -Isw/include -I$(BUILD)/test/sw_hn sw/test/hn_regs_offsets.c \
	    -o $(BUILD)/test/sw_hn/hn_regs_offsets && $(BUILD)/test/sw_hn/hn_regs_offsets; } \
	  > $(BUILD)/test/sw_hn.log 2>&1 && \
	  echo "PASS hn_register_header" > $(BUILD)/test/hn_register_header.result || \
	  { tail -30 $(BUILD)/test/sw_hn.log; echo "FAIL hn_register_header" > $(BUILD)/test/hn_register_header.result; }

test-top: test-top-x1 test-top-x4 test-top-hn test-top-hn-sys

# The same top-level tests on Verilator, with results kept apart
test-top-verilator:
	@$(MAKE) --no-print-directory -k test-top COCOTB_SIM=verilator \
	  X1_RESULTS=$(BUILD)/test/verilator X4_RESULTS=$(BUILD)/test/verilator \
	  HN_RESULTS=$(BUILD)/test/verilator HN_SYS_RESULTS=$(BUILD)/test/verilator

# FORMAL
# Proofs of the write engine at four trackers; any task that does not pass fails the target.
formal:
	dv/formal/run.sh $(BUILD)/formal $(JOBS)

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C dv/murphi

clean:
	rm -rf $(BUILD)
