# SIMULATION

SEED ?= 1
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps --seed $(SEED)
SIM_RUN = $(SIM) $(SIM_FLAGS)

# Start the named modules from random two-state values drawn from SEED
sim_random_start = --two-state=random:$(SEED) $(foreach module,$(1),--two-state-module $(module))

# Behavioural models of the SRAM macros, for builds with CBD_SRAM_MACROS
SIM_SRAM_MODELS = +define+FUNCTIONAL -v $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v -v $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v -y $(SRAM_MODEL_DIR) +libext+.v $(addprefix -v ,$(SRAM_CORE_MODELS))

# ELABORATION CHECK

# TOP and ELAB_DEFINES are set for each run by the top Makefile
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox cbd_clock_gate $(ELAB_DEFINES) -f $(RTL_LIST)
