# Cocotb test modules on Poppy, or on Verilator with COCOTB_SIM=verilator.

SIM ?= poppy
COCOTB_SIM ?= $(SIM)
COCOTB_SEED ?= 1
COCOTB_RANDOM_INIT ?= 1
COCOTB_PYTHON ?= $(shell command -v python3)
COCOTB_TIMESCALE := 1ns/1ps
COCOTB_JOBS ?= $(shell nproc)
VERILATOR ?= verilator

# Evaluated once, on first use.
COCOTB_GPI_USERS = $(eval COCOTB_GPI_USERS := $(shell $(COCOTB_PYTHON) -m cocotb_tools.config \
  --libpython);$(shell $(COCOTB_PYTHON) -m cocotb_tools.config --pygpi-entry-point))$(COCOTB_GPI_USERS)
COCOTB_LIB_DIR = $(eval COCOTB_LIB_DIR := $(shell $(COCOTB_PYTHON) -m cocotb_tools.config \
  --lib-dir))$(COCOTB_LIB_DIR)
COCOTB_SHARE = $(eval COCOTB_SHARE := $(shell $(COCOTB_PYTHON) -m cocotb_tools.config \
  --share))$(COCOTB_SHARE)
COCOTB_ICARUS_VPI = $(eval COCOTB_ICARUS_VPI := $(shell $(COCOTB_PYTHON) -m cocotb_tools.config \
  --lib-name-path vpi icarus))$(COCOTB_ICARUS_VPI)

# ENVIRONMENT OF ONE RUN
# $(call cocotb_env,TOP,MODULE,OUTDIR,PYTHONPATH)
cocotb_env = COCOTB_TOPLEVEL=$(1) COCOTB_TEST_MODULES=$(2) \
  COCOTB_RESULTS_FILE=$(abspath $(3))/results.xml COCOTB_RANDOM_SEED=$(COCOTB_SEED) \
  PYGPI_PYTHON_BIN=$(COCOTB_PYTHON) GPI_USERS='$(COCOTB_GPI_USERS)' \
  PYTHONPATH=$(4) CKB_TB_OUT=$(abspath $(3)) CKB_TB_SIM=$(COCOTB_SIM)

# POPPY
# Random start state makes the design's own state two-state, so unknowns inside it are not seen.
cocotb_poppy_init = $(if $(filter 1,$(COCOTB_RANDOM_INIT)),--two-state=random:$(COCOTB_SEED) \
  $(addprefix --two-state-module ,$(1)))

# FILELISTS may name several file lists.
# $(call cocotb_poppy,TOP,FILELISTS,HARNESS,DUT)
cocotb_poppy = $(SIM) sim --timescale $(COCOTB_TIMESCALE) -vpi $(COCOTB_ICARUS_VPI) \
  $(addprefix -f ,$(2)) $(3) --top $(1) --seed $(COCOTB_SEED) $(call cocotb_poppy_init,$(4))

# VERILATOR
# One build per top and build folder; every test module runs on the same model.
cocotb_vl_init_build = $(if $(filter 1,$(COCOTB_RANDOM_INIT)),--x-assign unique --x-initial unique)
cocotb_vl_init_run = $(if $(filter 1,$(COCOTB_RANDOM_INIT)),+verilator+rand+reset+2 \
  +verilator+seed+$(COCOTB_SEED))

# Line, branch and cover-property counts, written per run beside its results
VL_COVERAGE ?= 1
VL_COVERAGE_FLAGS = $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user)
vl_coverage_file = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(1))

# $(call cocotb_vl_build,TOP,FILELISTS,HARNESS,MDIR)
# Functions are split at 1,000 statements, because the compiler spent minutes on one function of
# 10,000 lines once the model counted coverage.
cocotb_vl_build = $(VERILATOR) -cc --exe -Mdir $(4) --top-module $(1) --prefix Vtop -o Vtop \
  --vpi --public-flat-rw --assert --timescale $(COCOTB_TIMESCALE) -Wno-fatal -Wno-lint -Wno-style \
  --output-split-cfuncs 1000 $(VL_COVERAGE_FLAGS) $(cocotb_vl_init_build) $(addprefix -f ,$(2)) $(3) \
  $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" && \
  $(MAKE) -s -C $(4) -f Vtop.mk -j$(COCOTB_JOBS)

# $(call cocotb_verilator,TOP,FILELISTS,HARNESS,DUT,MDIR,OUTDIR)
cocotb_verilator = $(5)/Vtop $(cocotb_vl_init_run) $(call vl_coverage_file,$(abspath $(6))/coverage.dat)

# ONE TEST MODULE
# $(call cocotb_run,TOP,FILELISTS,HARNESS,DUT,MODULE,OUTDIR,PYTHONPATH,MDIR)
# Leaves OUTDIR/results.xml, OUTDIR/sim.log and OUTDIR/sim.rc. On Verilator the model must
# already be built in MDIR by cocotb_vl_build.
cocotb_run = mkdir -p $(6) && rm -f $(6)/results.xml $(6)/sim.rc $(6)/coverage.dat && \
  { $(call cocotb_env,$(1),$(5),$(6),$(7)) \
    $(if $(filter verilator,$(COCOTB_SIM)),$(call cocotb_verilator,$(1),$(2),$(3),$(4),$(8),$(6)), \
      $(call cocotb_poppy,$(1),$(2),$(3),$(4))) > $(6)/sim.log 2>&1; echo $$? > $(6)/sim.rc; }

# $(call cocotb_check,OUTDIR,NAME,RESULT): exits non-zero on any failure; writes PASS or FAIL lines
cocotb_check = $(COCOTB_PYTHON) dv/scripts/check_results.py $(1)/results.xml --rc-file $(1)/sim.rc \
  --log $(1)/sim.log --name $(2) --result $(3)
