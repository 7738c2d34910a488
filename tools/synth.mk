SYNTH_THREADS ?= $(shell nproc)

# Synthesis builds for 90% of the period, so the netlist keeps a margin for
# the wires and clock tree of layout. Slack is still reported at the full
# period.
SYNTH_AIM ?= 0.9
SYNTH_EFFORT ?= medium

# $(call synth_netlist,FILELIST,TOP,SDC,OUTDIR,LIBS,MACRO_LIBS,LEFS,DONT_USE,RESET[,KEEP])
# Netlist, setup reports and a summary by unit at the corner of LIBS. The inner
# stages in OUTDIR/stages guide the equivalence check and leave the netlist as it is.
# The modules in KEEP stay as modules with the ports of their text.
synth_netlist = $(SYNTH) tools/synth.tcl top $(2) files $(1) sdc $(3) out $(4) \
  libs "$(5)" macro_libs "$(6)" lefs "$(7)" dont_use "$(8)" reset "$(9)" aim $(SYNTH_AIM) effort $(SYNTH_EFFORT) \
  threads $(SYNTH_THREADS) stages $(4)/stages $(if $(strip $(10)),keep "$(strip $(10))") \
  > $(4)/synth.log 2>&1

# $(call synth_estimate,LOG): the setup slack in ps that synthesis expects
# after layout, taken from the closing note of its log
synth_estimate = sed -n -e 's/.*FLOW-040.* met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.*FLOW-040.* missed by \([0-9.]*\) ps.*/-\1/p' $(1)

# $(call sta_netlist,NETLIST,TOP,SDC,OUTDIR,LIBS): setup and hold of a netlist
# at the corner of LIBS, clocks ideal and wires without load
sta_netlist = mkdir -p $(4) && STA_LIBS="$(5)" STA_NETLIST=$(1) STA_TOP=$(2) STA_SDC=$(3) \
  STA_OUT=$(4) $(PNR) -exit -no_init syn/sta.tcl > $(4)/sta.log 2>&1
