# team tool commands; the rest of the build names only these variables

# simulator: $(call sim_run,SOURCES,TOP,SEED) compiles and runs at once, exit 1 on $error or a failed assertion
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps
sim_run = $(SIM) $(SIM_FLAGS) $(1) --top $(2) --seed $(3)
# the same from a random start state of every unreset flip-flop
sim_run_rand = $(SIM) $(SIM_FLAGS) --two-state=random:$(3) $(1) --top $(2) --seed $(3)

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB ?= gatesyn lint
ELAB_FLAGS ?= --rules chip --no-latches
elab_run = $(ELAB) $(ELAB_FLAGS) --top $(2) $(1)

# synthesis
SYNTH ?= gatesyn
