# Top-level tests of the four-port bridge. Needs tools/cocotb.mk.

X4_MODULES := $(sort $(basename $(notdir $(wildcard dv/tests/test_x4_*.py))))
X4_FILES ?= dv/tb/x4_sim.f
X4_HARNESS := dv/tb/tb_x4.sv
X4_OUT ?= build/test/x4_$(COCOTB_SIM)
X4_RESULTS ?= build/test
X4_PYTHONPATH := $(CURDIR):$(CURDIR)/dv/tests

.PHONY: test-top-x4 x4-model

test-top-x4: $(addprefix x4-,$(X4_MODULES))

# The simulator compiles with every run; only Verilator has a model to build first.
x4-model:
ifeq ($(COCOTB_SIM),verilator)
	@mkdir -p $(X4_OUT)
	@$(call cocotb_vl_build,tb_x4,$(X4_FILES),$(X4_HARNESS),$(X4_OUT)/verilator_tb_x4) \
	  > $(X4_OUT)/verilator_build.log 2>&1 || { tail -40 $(X4_OUT)/verilator_build.log; exit 1; }
endif

x4-test_x4_%: x4-model
	@rm -f $(X4_RESULTS)/top_x4_$*.result
	@$(call cocotb_run,tb_x4,$(X4_FILES),$(X4_HARNESS),ckb_iob_x4,test_x4_$*,$(X4_OUT)/$*,$(X4_PYTHONPATH),$(X4_OUT)/verilator_tb_x4)
	@$(call cocotb_check,$(X4_OUT)/$*,top_x4_$*,$(X4_RESULTS)/top_x4_$*.result) || \
	  test -s $(X4_RESULTS)/top_x4_$*.result || echo "FAIL top_x4_$*" > $(X4_RESULTS)/top_x4_$*.result
