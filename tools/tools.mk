# ============================================================================
# tools.mk : commands of the simulator, synthesis, router and equivalence
# ============================================================================

SIM_RUN      := $(ROOT)/tools/sim_run.sh
ELAB_RUN     := $(ROOT)/tools/elab_run.sh
COCOTB_RUN   := $(ROOT)/tools/cocotb_run.sh
PNR_RUN      := $(ROOT)/tools/pnr_run.sh
PNR_EQ_RUN   := $(ROOT)/tools/eqcheck_run.sh
PNR_GATE_RUN := $(ROOT)/tools/gate_run.sh

# Cores that one simulator run takes
SIM_CORES    := 1
export SIM_CORES
