# Equivalence of each variant from its RTL to its routed netlist. Needs syn/synth.mk, syn/pnr.mk
# and tools/equiv.mk.
#
# The chain has two links. The netlist of synth-VARIANT keeps its units (SYN_KEEP_VARIANT), and
# each kept module is proved against its RTL module at the parameters of its instance, with the
# kept modules below it as boxes compared at their pins. Layout keeps the same modules and
# registers, and the routed netlist is compared with the synthesized one register by register. No
# proof against the RTL takes the whole design.

EQUIV_VARIANTS ?= x1 x4
EQUIV_OUT ?= build/equiv
EQUIV_LIBS = $(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)

# Physical cells of layout, which have no logic
EQUIV_PHYSICAL_CELLS ?= TAPCELL_* FILLER* DECAP*
EQUIV_ROUTED_x1 ?= $(PNR_OUT)/x1/results/asap7/x1/base/6_final.v
EQUIV_ROUTED_x4 ?= $(PNR_OUT)/x4/results/asap7/x4/base/6_final.v

# The reset synchronizer is proved from power-up, like the top, because the units' proofs start
# from the reset that it gives them.
EQUIV_POWER_UP ?= ckb_rst_sync

.PHONY: equiv equiv-hier equiv-routed

equiv: equiv-hier equiv-routed

# RTL AGAINST THE NETLIST WITH KEPT UNITS
# Every proof runs and writes one verdict line to summary.txt, and the target fails unless every
# line is a pass. The netlist comes from synth-VARIANT, which runs first if it is missing.
equiv-hier: $(addprefix equiv-hier-,$(EQUIV_VARIANTS))

equiv-hier-%:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYN_OUT)/$*/synth/ckb_iob_$*.v || $(MAKE) --no-print-directory synth-$* || \
	  test -f $(SYN_OUT)/$*/synth/ckb_iob_$*.v
	@rm -rf $(EQUIV_OUT)/$*/hier
	@mkdir -p $(EQUIV_OUT)/$*/hier
	@out=$(EQUIV_OUT)/$*/hier; \
	$(EQUIV_LEVELS) --netlist $(SYN_OUT)/$*/synth/ckb_iob_$*.v --top ckb_iob_$* \
	  --units "$(SYN_KEEP_$*)" --power-up "$(EQUIV_POWER_UP)" --work $$out/levels \
	  --reference '$(call equiv_boxed_reference,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},$(EQUIV_LIBS),{boxes})' \
	  --top-proof '$(call equiv_boxed,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},{netlist_module},clk_i,none,$(EQUIV_LIBS),{boxes})' \
	  --unit-proof '$(call equiv_boxed,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},{netlist_module},clk_i,rst_ni=0,$(EQUIV_LIBS),{boxes})' \
	  > $$out/levels.log 2>&1; \
	{ cat $$out/levels/summary.txt || echo "FAIL ckb_iob_$*: no summary of the levels, see $$out/levels.log"; } \
	  > $$out/summary.txt 2> /dev/null; \
	echo "ckb_iob_$*: RTL against the netlist with kept units"; \
	cat $$out/summary.txt; \
	! grep -q -v "^PASS" $$out/summary.txt

# ROUTED AGAINST SYNTHESIZED
# The routed netlist of make pnr-VARIANT, or one given as EQUIV_ROUTED_VARIANT=PATH, against the
# synthesized netlist it was laid out from, register by register through all modules at once.
# Module by module the two differ at outputs that nothing reads, whose drivers layout removes as
# dead logic, so that comparison is not made.
equiv-routed: $(addprefix equiv-routed-,$(EQUIV_VARIANTS))

equiv-routed-%:
	@test -f $(SYN_OUT)/$*/synth/ckb_iob_$*.v || { echo "equiv: no synthesized netlist of $*"; exit 1; }
	@test -f $(EQUIV_ROUTED_$*) || { echo "equiv: no routed netlist $(EQUIV_ROUTED_$*)"; exit 1; }
	@rm -rf $(EQUIV_OUT)/$*/routed
	@mkdir -p $(EQUIV_OUT)/$*/routed
	$(call equiv_netlists,$(EQUIV_OUT)/$*/routed,ckb_iob_$*,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,$(EQUIV_ROUTED_$*),clk_i,$(EQUIV_LIBS),$(EQUIV_PHYSICAL_CELLS))
