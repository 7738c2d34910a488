# Commands of the simulator, synthesis, router and equivalence checker.
# Every other file reaches them through these variables.

SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck

# $(call sim_unit,FILELIST,TOP,SEED,LOG,DUT,PLUSARGS): self-checking SystemVerilog testbench, exits non-zero
# on $error; the design under test starts from a random two-state value drawn from the seed
sim_unit = $(SIM) sim -f $(1) --top $(2) --seed $(3) +incdir+rtl/common \
  --two-state=random:$(3) --two-state-module $(5) $(6) > $(4) 2>&1

# $(call elab_check,FILELIST,TOP,LOG): no latch, loop, undriven or multiply driven net
elab_check = $(SYNTH) lint --top $(2) --rules chip --no-latches -f $(1) \
  $(addprefix --ours ,$(wildcard rtl/common/macro/*.sv)) > $(3) 2>&1

# $(call sim_compile,FILELIST,TOP,LOG): compile only, to tell a build error from a failing test
sim_compile = $(SIM) sim --lint-only -f $(1) --top $(2) +incdir+rtl/common > $(3) 2>&1
