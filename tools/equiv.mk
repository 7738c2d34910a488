# Equivalence checker settings. A run that reaches the wall-clock budget ends
# without an answer, which fails.
EQUIV_WALL_S ?= 3600
EQUIV_THREADS ?= 3
EQUIV_RSS_GB ?= 12
EQUIV_RESET_CYCLES ?= 4

# $(call equiv_netlists,WORK,TOP,GOLDEN,NETLIST,CLOCK,LIBS,IGNORED_CELLS)
# NETLIST against the GOLDEN netlist it came from, register by register.
equiv_netlists = tools/equiv.sh --work $(1) --top $(2) --golden $(3) --netlist $(4) \
  $(if $(strip $(7)),--ignore "$(strip $(7))") --clock $(5) --reset none --reset-cycles 0 \
  --wall $(EQUIV_WALL_S) --threads $(EQUIV_THREADS) --rss $(EQUIV_RSS_GB) $(addprefix --lib ,$(6))

# A kept module of a netlist with kept hierarchy gets a budget of its own
EQUIV_UNIT_WALL_S ?= 3600

# $(call equiv_boxed_reference,WORK,MODULE,PARAMETERS,FILELIST,NETLIST,LIBS,BOXES)
# Only the reference of MODULE at PARAMETERS (NAME=VALUE ..), with the modules BOXES left as boxes
# named by their parameters.
equiv_boxed_reference = tools/equiv.sh --work $(1) --top $(2) --param "$(3)" --files $(4) \
  --netlist $(5) --box "$(7)" --apart --reference-only --clock none --reset none --reset-cycles 0 \
  --wall $(EQUIV_WALL_S) --threads $(EQUIV_THREADS) --rss $(EQUIV_RSS_GB) $(addprefix --lib ,$(6))

# $(call equiv_boxed,WORK,MODULE,PARAMETERS,FILELIST,NETLIST,NETLIST_MODULE,CLOCK,RESET,LIBS,BOXES)
# NETLIST_MODULE against the RTL of MODULE at PARAMETERS, with the instances of BOXES in both
# compared at their pins. RESET (NAME=LEVEL) is held for EQUIV_RESET_CYCLES, or with none the proof
# runs from power-up.
equiv_boxed = tools/equiv.sh --work $(1) --top $(2) --param "$(3)" --files $(4) --netlist $(5) \
  --netlist-top $(6) --box "$(10)" --apart --clock $(7) --reset $(8) \
  --reset-cycles $(if $(filter none,$(8)),0,$(EQUIV_RESET_CYCLES)) --wall $(EQUIV_UNIT_WALL_S) \
  --threads $(EQUIV_THREADS) --rss $(EQUIV_RSS_GB) $(addprefix --lib ,$(9))

# Proves a netlist with kept modules level by level, given the commands above as templates
EQUIV_LEVELS = python3 tools/equiv_hier.py prove
