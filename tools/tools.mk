# ============================================================================
# tools.mk : commands of the simulator, synthesis, router and equivalence
# ============================================================================

SIM_RUN      := $(ROOT)/tools/sim_run.sh
ELAB_RUN     := $(ROOT)/tools/elab_run.sh
COCOTB_RUN   := $(ROOT)/tools/cocotb_run.sh
