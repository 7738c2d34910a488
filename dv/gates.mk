# Gate-level top-level test of each variant's netlist. Needs tools/cocotb.mk and tools/gates.mk.
# The netlist defaults to the synthesized one; a routed one is given as
# GATES_NETLIST_x1=PATH or GATES_NETLIST_x4=PATH.

GATES_VARIANTS ?= x1 x4
GATES_OUT ?= build/gates
GATES_NETLIST_x1 ?= build/syn/x1/synth/ckb_iob_x1.v
GATES_NETLIST_x4 ?= build/syn/x4/synth/ckb_iob_x4.v
GATES_PYTHONPATH := $(CURDIR):$(CURDIR)/dv/tests

.PHONY: gates

gates: $(addprefix gates-,$(GATES_VARIANTS))

# The netlist starts from X, so the random two-state start of the RTL runs is off.
gates-%: COCOTB_RANDOM_INIT = 0
gates-%: COCOTB_SIM = $(SIM)
gates-%:
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set"; exit 1; }
	@for file in $(GATES_NETLIST_$*) dv/tb/$*_gates.f dv/tb/tb_$*.sv dv/tests/gates_$*.py \
	  $(GATES_CELL_MODELS); do test -f $$file || { echo "gates: missing $$file"; exit 1; }; done
	@rm -rf $(GATES_OUT)/$*
	@mkdir -p $(GATES_OUT)/$*
	@start=$$(date +%s); \
	$(call cocotb_run,tb_$*,dv/tb/$*_gates.f,$(gates_sim_options) $(GATES_NETLIST_$*) dv/tb/tb_$*.sv,,gates_$*,$(GATES_OUT)/$*,$(GATES_PYTHONPATH),); \
	echo "wall time (s): $$(( $$(date +%s) - start ))" > $(GATES_OUT)/$*/time.txt
	@cat $(GATES_OUT)/$*/time.txt
	@$(call cocotb_check,$(GATES_OUT)/$*,gates_$*,$(GATES_OUT)/$*/result.txt)
