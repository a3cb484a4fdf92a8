# gate-level simulation: the kit's cell models in four states, timing paths and checks off,
# every flip-flop from X

GATE_CELL_DIR ?= $(ASAP7_DIR)/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_SIM_FLAGS ?= --timescale 1ns/1ps -nospecify --threads 2

# $(call gate_sim_run,SOURCES,TOP,SEED,PARAMETERS); PARAMETERS are NAME=VALUE settings of the top module
gate_sim_run = $(SIM) $(GATE_SIM_FLAGS) $(addprefix -v ,$(GATE_CELLS)) -DSMG_GATE $(addprefix -G,$(4)) $(1) \
  --top $(2) --seed $(3)

# $(call gate_sim_run_rand,SOURCES,TOP,SEED,MODULE,PARAMETERS): the same from a random value in every
# flip-flop and memory word of MODULE, drawn from the seed
gate_sim_run_rand = $(call gate_sim_run,--two-state=random:$(3) --two-state-module $(4) $(1),$(2),$(3),$(5))
