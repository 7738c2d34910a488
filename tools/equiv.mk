# Equivalence checker settings. A run that reaches the wall-clock budget ends
# without an answer, which fails.
EQUIV_WALL_S ?= 3600
EQUIV_THREADS ?= 3
EQUIV_RSS_GB ?= 12
EQUIV_RESET_CYCLES ?= 4

# $(call equiv_netlist,WORK,TOP,FILELIST,NETLIST,STAGES,CLOCK,RESET,LIBS,IGNORED_CELLS)
# Reference from the RTL, job file and proof in WORK, after RESET (NAME=LEVEL) is held for
# EQUIV_RESET_CYCLES. STAGES and IGNORED_CELLS may be empty.
equiv_netlist = tools/equiv.sh --work $(1) --top $(2) --files $(3) --netlist $(4) \
  $(if $(strip $(5)),--stages $(5)) $(if $(strip $(9)),--ignore "$(strip $(9))") --clock $(6) \
  --reset $(7) --reset-cycles $(EQUIV_RESET_CYCLES) --wall $(EQUIV_WALL_S) --threads $(EQUIV_THREADS) \
  --rss $(EQUIV_RSS_GB) $(addprefix --lib ,$(8))

# $(call equiv_netlists,WORK,TOP,GOLDEN,NETLIST,CLOCK,LIBS,IGNORED_CELLS)
# NETLIST against the GOLDEN netlist it came from, register by register.
equiv_netlists = tools/equiv.sh --work $(1) --top $(2) --golden $(3) --netlist $(4) \
  $(if $(strip $(7)),--ignore "$(strip $(7))") --clock $(5) --reset none --reset-cycles 0 \
  --wall $(EQUIV_WALL_S) --threads $(EQUIV_THREADS) --rss $(EQUIV_RSS_GB) $(addprefix --lib ,$(6))
