include tools/pnr.mk

PNR_VARIANTS ?= x1 x4
PNR_OUT ?= build/pnr

# A run takes at most four cores, fewer where the machine has fewer.
PNR_CORES ?= $(shell cores=$$(nproc); echo $$((cores < 4 ? cores : 4)))

.PHONY: pnr

pnr: $(addprefix pnr-,$(PNR_VARIANTS))

# Each variant is synthesized afresh and laid out from scratch into
# build/pnr/VARIANT. The routed netlist is results/asap7/VARIANT/base/6_final.v
# in that folder. The synthesis target also fails on its own timing verdict,
# which layout supersedes, so only a missing netlist stops layout here.
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f syn/pnr/$*/config.mk || { echo "pnr: no syn/pnr/$*/config.mk"; exit 1; }
	@$(MAKE) --no-print-directory synth-$* SYNTH_THREADS=$(PNR_CORES) || test -f $(SYN_OUT)/$*/synth/ckb_iob_$*.v || \
	  { echo "pnr: synthesis wrote no netlist for $*"; exit 1; }
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*
	@date +%s > $(PNR_OUT)/$*/start
	$(call pnr_flow,syn/pnr/$*/config.mk,$(SYN_OUT)/$*/synth/ckb_iob_$*.v,$(PNR_OUT)/$*,$(PNR_CORES),$(PNR_OUT)/$*/flow.log) || \
	  { tail -30 $(PNR_OUT)/$*/flow.log; exit 1; }
	@date +%s > $(PNR_OUT)/$*/end
	@python3 syn/pnr_summary.py $(PNR_OUT)/$* $* | tee $(PNR_OUT)/$*/summary.txt
	@python3 syn/pnr_summary.py --verdict $(PNR_OUT)/$*/summary.txt
