# Simulator options and cell models for netlists. Cells run from X with their
# timing checks and paths off.

GATES_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS = $(sort $(wildcard $(GATES_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATES_CELL_DIR)/empty.v
GATES_THREADS ?= 2
gates_sim_options = -nospecify --threads $(GATES_THREADS) --build-threads $(GATES_THREADS) \
  $(addprefix -v ,$(GATES_CELL_MODELS))
