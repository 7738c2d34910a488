# System tests of the one-port bridge on agent 0 of the home node. Needs tools/cocotb.mk.

HN_SYS_MODULES := $(sort $(basename $(notdir $(wildcard dv/tests/test_hn_sys_*.py))))
HN_SYS_FILES ?= rtl/ckb_iob_x1.f rtl/ckb_hn.f rtl/macro_models.f
HN_SYS_HARNESS := dv/tb/tb_x1.sv dv/tb/tb_hn_sys.sv
HN_SYS_OUT ?= build/test/hn_sys_$(COCOTB_SIM)
HN_SYS_RESULTS ?= build/test
HN_SYS_PYTHONPATH := $(CURDIR):$(CURDIR)/dv/tests
# The two designs share packages and common modules, so their file lists are merged without repeats.
HN_SYS_LIST = $(HN_SYS_OUT)/files.f
# Both designs start from a random state; the harness does not.
HN_SYS_DUTS := ckb_iob_x1 ckb_hn

.PHONY: test-top-hn-sys hn-sys-model

test-top-hn-sys: $(addprefix hn-sys-,$(HN_SYS_MODULES))

$(HN_SYS_LIST): $(HN_SYS_FILES)
	@mkdir -p $(dir $@)
	@awk '!seen[$$0]++' $(HN_SYS_FILES) > $@

# The simulator compiles with every run; only Verilator has a model to build first.
hn-sys-model: $(HN_SYS_LIST)
ifeq ($(COCOTB_SIM),verilator)
	@mkdir -p $(HN_SYS_OUT)
	@$(call cocotb_vl_build,tb_hn_sys,$(HN_SYS_LIST),$(HN_SYS_HARNESS),$(HN_SYS_OUT)/verilator_tb_hn_sys) \
	  > $(HN_SYS_OUT)/verilator_build.log 2>&1 || { tail -40 $(HN_SYS_OUT)/verilator_build.log; exit 1; }
endif

hn-sys-test_hn_sys_%: hn-sys-model
	@mkdir -p $(HN_SYS_RESULTS)
	@rm -f $(HN_SYS_RESULTS)/top_hn_sys_$*.result
	@$(call cocotb_run,tb_hn_sys,$(HN_SYS_LIST),$(HN_SYS_HARNESS),$(HN_SYS_DUTS),test_hn_sys_$*,$(HN_SYS_OUT)/$*,$(HN_SYS_PYTHONPATH),$(HN_SYS_OUT)/verilator_tb_hn_sys)
	@$(call cocotb_check,$(HN_SYS_OUT)/$*,top_hn_sys_$*,$(HN_SYS_RESULTS)/top_hn_sys_$*.result) || \
	  test -s $(HN_SYS_RESULTS)/top_hn_sys_$*.result || echo "FAIL top_hn_sys_$*" > $(HN_SYS_RESULTS)/top_hn_sys_$*.result
