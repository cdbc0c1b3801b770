# Commands of the simulation and synthesis tools

# Simulator: compiles and runs in one step, exits 1 on $error or a failed assertion
SIM := poppy sim
SIM_FLAGS :=
SIM_CMD := $(SIM) $(SIM_FLAGS) -f {files} --top {top} --seed {seed}

# Random two-state start of the named module, added once per module
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}

# Synthesis lint: refuses latches, loops, undriven and multiply driven nets.
# The clock gate and the RAM macros stay black boxes.
ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --portable \
	--blackbox fz_clk_gate \
	--blackbox fakeram7_2048x39 \
	--blackbox fakeram7_256x32
ELAB_CMD := $(ELAB) $(ELAB_FLAGS) --top {top} -f {files}

# Version queries for the check that the tools are present
SIM_VERSION := poppy --version
ELAB_VERSION := gatesyn --version

export FZ_SIM_CMD := $(SIM_CMD)
export FZ_SIM_RANDOM_INIT := $(SIM_RANDOM_INIT)
