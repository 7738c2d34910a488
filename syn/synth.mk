include tools/synth.mk

SYN_VARIANTS ?= x1 x4
SYN_SDC ?= syn/ckb_iob.sdc
SYN_OUT ?= build/syn

# LIBRARIES
# Regular threshold cells, as the stock flow uses for ASAP7. The driving cell
# in the constraints is of this threshold too.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_VT ?= RVT
SYN_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
asap7_libs = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_$(SYN_VT)_$(1)_nldm_211120.lib.gz \
  INVBUF_$(SYN_VT)_$(1)_nldm_220122.lib.gz \
  OA_$(SYN_VT)_$(1)_nldm_211120.lib.gz \
  SEQ_$(SYN_VT)_$(1)_nldm_220123.lib \
  SIMPLE_$(SYN_VT)_$(1)_nldm_211120.lib.gz)
SYN_SLOW_LIBS = $(call asap7_libs,SS)
SYN_FAST_LIBS = $(call asap7_libs,FF)
SYN_MACRO_LIBS = $(SYN_LIB_DIR)/fakeregfile_128x64.lib
SYN_LEFS = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
  $(PLATFORM_DIR)/lef/asap7sc7p5t_28_$(patsubst %VT,%,$(SYN_VT))_1x_220121a.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# KEPT UNITS
# The units keep the ports of their text and nothing is optimised across their borders, so layout
# carries the same modules and each is proved against its RTL alone. Inside the write and read
# engines their parts are kept as well, because the engines whole took the equivalence checker far
# longer. The reset synchronizer is kept as the wrapper it is.
SYN_KEEP_x1 ?= ckb_rst_sync ckb_fe ckb_wr ckb_rd ckb_fab ckb_safety ckb_regs ckb_ctrl \
  ckb_order_chain ckb_wr_alloc ckb_wr_trk ckb_wr_snoop ckb_wr_commit ckb_wr_btable \
  ckb_rd_trk ckb_rd_gen ckb_rd_out
SYN_KEEP_x4 ?= $(SYN_KEEP_x1) ckb_port_arb

.PHONY: synth

synth: $(addprefix synth-,$(SYN_VARIANTS))

# Each variant is synthesized from its own file list into build/syn/VARIANT, with its units kept.
# The run fails if an input or report is missing, or if any of the three setup
# figures at the slow corner is negative: the estimate after layout, the
# netlist with wires by fan-out, and the netlist without wire load. Hold
# before placement is reported only, because layout repairs hold once the
# clock tree exists.
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for file in rtl/ckb_iob_$*.f $(SYN_SLOW_LIBS) $(SYN_FAST_LIBS) $(SYN_MACRO_LIBS) $(SYN_LEFS); do \
	  test -f $$file || { echo "synth: missing $$file"; exit 1; }; done
	@rm -rf $(SYN_OUT)/$*
	@mkdir -p $(SYN_OUT)/$*/synth
	$(call synth_netlist,rtl/ckb_iob_$*.f,ckb_iob_$*,$(SYN_SDC),$(SYN_OUT)/$*/synth,$(SYN_SLOW_LIBS),$(SYN_MACRO_LIBS),$(SYN_LEFS),$(SYN_DONT_USE),rst_ni,$(SYN_KEEP_$*)) || \
	  { tail -20 $(SYN_OUT)/$*/synth/synth.log; exit 1; }
	$(call sta_netlist,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,ckb_iob_$*,$(SYN_SDC),$(SYN_OUT)/$*/sta_slow,$(SYN_SLOW_LIBS) $(SYN_MACRO_LIBS)) || \
	  { tail -20 $(SYN_OUT)/$*/sta_slow/sta.log; exit 1; }
	$(call sta_netlist,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,ckb_iob_$*,$(SYN_SDC),$(SYN_OUT)/$*/sta_fast,$(SYN_FAST_LIBS) $(SYN_MACRO_LIBS)) || \
	  { tail -20 $(SYN_OUT)/$*/sta_fast/sta.log; exit 1; }
	@python3 syn/summary.py --synth $(SYN_OUT)/$*/synth --slow $(SYN_OUT)/$*/sta_slow \
	  --fast $(SYN_OUT)/$*/sta_fast \
	  --estimate "$$($(call synth_estimate,$(SYN_OUT)/$*/synth/synth.log))" > $(SYN_OUT)/$*/summary.txt
	@echo "ckb_iob_$*"
	@cat $(SYN_OUT)/$*/summary.txt
	@python3 syn/summary.py --verdict $(SYN_OUT)/$*/summary.txt
