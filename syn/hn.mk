# Synthesis of the home node. Needs syn/synth.mk.

HN_SYN_MACROS := fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64
HN_SYN_MACRO_LIBS = $(foreach macro,$(HN_SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
HN_SYN_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_$(patsubst %VT,%,$(SYN_VT))_1x_220121a.lef \
  $(foreach macro,$(HN_SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
HN_SYN_KEEP ?= ckb_rst_sync ckb_hn_port ckb_hn_arb ckb_hn_trk ckb_hn_sf ckb_hn_mem ckb_hn_lock \
  ckb_hn_safety ckb_hn_regs

.PHONY: synth-hn

# The port budgets and clock are those of the bridge, whose constraints name only clk_i and
# rst_ni, so one constraint file serves both blocks.
synth-hn:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for file in rtl/ckb_hn.f $(SYN_SLOW_LIBS) $(SYN_FAST_LIBS) $(HN_SYN_MACRO_LIBS) $(HN_SYN_LEFS); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@rm -rf $(SYN_OUT)/hn
	@mkdir -p $(SYN_OUT)/hn/synth
	$(call synth_netlist,rtl/ckb_hn.f,ckb_hn,$(SYN_SDC),$(SYN_OUT)/hn/synth,$(SYN_SLOW_LIBS),$(HN_SYN_MACRO_LIBS),$(HN_SYN_LEFS),$(SYN_DONT_USE),rst_ni,$(HN_SYN_KEEP)) || \
	  { tail -20 $(SYN_OUT)/hn/synth/synth.log; exit 1; }
	$(call sta_netlist,$(SYN_OUT)/hn/synth/ckb_hn.v,ckb_hn,$(SYN_SDC),$(SYN_OUT)/hn/sta_slow,$(SYN_SLOW_LIBS) $(HN_SYN_MACRO_LIBS)) || \
	  { tail -20 $(SYN_OUT)/hn/sta_slow/sta.log; exit 1; }
	$(call sta_netlist,$(SYN_OUT)/hn/synth/ckb_hn.v,ckb_hn,$(SYN_SDC),$(SYN_OUT)/hn/sta_fast,$(SYN_FAST_LIBS) $(HN_SYN_MACRO_LIBS)) || \
	  { tail -20 $(SYN_OUT)/hn/sta_fast/sta.log; exit 1; }
	@python3 syn/summary.py --synth $(SYN_OUT)/hn/synth --slow $(SYN_OUT)/hn/sta_slow \
	  --fast $(SYN_OUT)/hn/sta_fast \
	  --estimate "$$($(call synth_estimate,$(SYN_OUT)/hn/synth/synth.log))" > $(SYN_OUT)/hn/summary.txt
	@echo "ckb_hn"
	@cat $(SYN_OUT)/hn/summary.txt
	@python3 syn/summary.py --verdict $(SYN_OUT)/hn/summary.txt
