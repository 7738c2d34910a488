# Equivalence of each variant's netlist with its RTL. Needs syn/synth.mk and tools/equiv.mk.
# By default the synthesized netlist is checked, with the inner stages of synthesis as hints.
# A routed netlist is given as EQUIV_NETLIST_x1=PATH EQUIV_KIND=routed; the stages of the
# synthesis it came from still serve as hints.

EQUIV_VARIANTS ?= x1 x4
EQUIV_OUT ?= build/equiv
EQUIV_KIND ?= synth
EQUIV_NETLIST_x1 ?= $(SYN_OUT)/x1/synth/ckb_iob_x1.v
EQUIV_NETLIST_x4 ?= $(SYN_OUT)/x4/synth/ckb_iob_x4.v
EQUIV_STAGES_x1 ?= $(SYN_OUT)/x1/synth/stages
EQUIV_STAGES_x4 ?= $(SYN_OUT)/x4/synth/stages
EQUIV_LIBS = $(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)

# Physical cells of layout, which have no logic
EQUIV_IGNORED_CELLS ?= $(if $(filter routed,$(EQUIV_KIND)),TAPCELL_* FILLER* DECAP*)

.PHONY: equiv

equiv: $(addprefix equiv-,$(EQUIV_VARIANTS))

equiv-%:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	$(call equiv_netlist,$(EQUIV_OUT)/$*/$(EQUIV_KIND),ckb_iob_$*,rtl/ckb_iob_$*.f,$(EQUIV_NETLIST_$*),$(EQUIV_STAGES_$*),clk_i,rst_ni=0,$(EQUIV_LIBS),$(EQUIV_IGNORED_CELLS))

# ROUTED AGAINST SYNTHESIZED
# The routed netlist of a variant, given as EQUIV_ROUTED_x1=PATH, is proved equal to the
# synthesized netlist it was laid out from. With equiv-VARIANT this chains to the RTL.
.PHONY: equiv-routed

equiv-routed: $(addprefix equiv-routed-,$(EQUIV_VARIANTS))

equiv-routed-%:
	@test -n "$(EQUIV_ROUTED_$*)" || { echo "equiv: give the routed netlist as EQUIV_ROUTED_$*=PATH"; exit 1; }
	$(call equiv_netlists,$(EQUIV_OUT)/$*/routed_to_synth,ckb_iob_$*,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,$(EQUIV_ROUTED_$*),clk_i,$(EQUIV_LIBS),TAPCELL_* FILLER* DECAP*)

# UNIT BY UNIT
# Each unit of the one-port core is synthesized on its own, by the same script and with its
# default parameters, and proved against its RTL. This covers the synthesis of each unit, not the
# netlist of the whole variant, and leaves out the logic of the core and the top around the units.
EQUIV_UNITS ?= fe wr rd fab safety regs ctrl
EQUIV_UNIT_MACROS ?= wr rd

.PHONY: equiv-units

equiv-units: $(addprefix equiv-unit-,$(EQUIV_UNITS))

equiv-unit-%:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(EQUIV_OUT)/units/$*
	@mkdir -p $(EQUIV_OUT)/units/$*/synth
	@grep -v "^rtl/top/" rtl/ckb_iob_x1.f > $(EQUIV_OUT)/units/$*/files.f
	$(call synth_netlist,$(EQUIV_OUT)/units/$*/files.f,ckb_$*,$(SYN_SDC),$(EQUIV_OUT)/units/$*/synth,$(SYN_SLOW_LIBS),$(if $(filter $*,$(EQUIV_UNIT_MACROS)),$(SYN_MACRO_LIBS)),$(SYN_LEFS),$(SYN_DONT_USE),rst_ni) || \
	  { tail -20 $(EQUIV_OUT)/units/$*/synth/synth.log; exit 1; }
	$(call equiv_netlist,$(EQUIV_OUT)/units/$*/equiv,ckb_$*,$(EQUIV_OUT)/units/$*/files.f,$(EQUIV_OUT)/units/$*/synth/ckb_$*.v,$(EQUIV_OUT)/units/$*/synth/stages,clk_i,rst_ni=0,$(EQUIV_LIBS))

# KEPT HIERARCHY
# Each variant is synthesized again, by the same script and settings, with its units kept as
# modules whose ports are those of the text and across which nothing is optimised. Every kept module
# of that netlist is proved against its RTL module at the parameters of its instance, with the kept
# modules below it as boxes compared at their pins, and the netlist is proved equal to the flat
# netlist of layout. With equiv-routed this chains the RTL to the routed netlist. A unit that is
# too large for the checker is split by keeping some of its own modules as well.
EQUIV_HIER_UNITS_x1 ?= ckb_fe ckb_wr ckb_rd ckb_fab ckb_safety ckb_regs ckb_ctrl \
  ckb_order_chain ckb_wr_alloc ckb_wr_trk ckb_wr_snoop ckb_wr_commit ckb_wr_btable \
  ckb_rd_trk ckb_rd_gen ckb_rd_out
EQUIV_HIER_UNITS_x4 ?= $(EQUIV_HIER_UNITS_x1) ckb_port_arb
EQUIV_HIER_OUT = $(EQUIV_OUT)/hier

.PHONY: equiv-hier

equiv-hier: $(addprefix equiv-hier-,$(EQUIV_VARIANTS))

# The flat netlist comes from synth-VARIANT, which runs first if it is missing. Every proof runs and
# writes one verdict line to summary.txt, and the target fails unless every line is a pass.
equiv-hier-%:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYN_OUT)/$*/synth/ckb_iob_$*.v || $(MAKE) synth-$*
	@rm -rf $(EQUIV_HIER_OUT)/$*
	@mkdir -p $(EQUIV_HIER_OUT)/$*/synth
	$(call synth_netlist,rtl/ckb_iob_$*.f,ckb_iob_$*,$(SYN_SDC),$(EQUIV_HIER_OUT)/$*/synth,$(SYN_SLOW_LIBS),$(SYN_MACRO_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),rst_ni,$(EQUIV_HIER_UNITS_$*)) || \
	  { tail -20 $(EQUIV_HIER_OUT)/$*/synth/synth.log; exit 1; }
	@out=$(EQUIV_HIER_OUT)/$*; \
	$(EQUIV_LEVELS) --netlist $$out/synth/ckb_iob_$*.v --top ckb_iob_$* \
	  --units "$(EQUIV_HIER_UNITS_$*)" --work $$out/levels \
	  --reference '$(call equiv_boxed_reference,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},$(EQUIV_LIBS),{boxes})' \
	  --top-proof '$(call equiv_boxed,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},{netlist_module},clk_i,none,$(EQUIV_LIBS),{boxes})' \
	  --unit-proof '$(call equiv_boxed,{work},{module},{parameters},rtl/ckb_iob_$*.f,{netlist},{netlist_module},clk_i,rst_ni=0,$(EQUIV_LIBS),{boxes})' \
	  > $$out/levels.log 2>&1; \
	$(call equiv_resynth,$$out/flat,ckb_iob_$*,$$out/synth/ckb_iob_$*.v,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,clk_i,rst_ni=0,$(EQUIV_LIBS)) > /dev/null; \
	{ cat $$out/levels/summary.txt || echo "FAIL ckb_iob_$*: no summary of the levels, see $$out/levels.log"; \
	  cat $$out/flat/verdict.txt || echo "FAIL ckb_iob_$*: no verdict against the flat netlist"; } \
	  > $$out/summary.txt 2> /dev/null; \
	echo "ckb_iob_$* with kept hierarchy, then against the flat netlist"; \
	cat $$out/summary.txt; \
	! grep -q -v "^PASS" $$out/summary.txt
