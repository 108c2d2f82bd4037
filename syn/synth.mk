# ============================================================================
# synth.mk : full-size synthesis of the slices at the slow corner
# ============================================================================

SYNTH_RUN      ?= $(ROOT)/tools/synth_run.sh
SYNTH_SLICES   := gsw_port gsw_core gsw_ctrl
SYNTH_SDC      := $(ROOT)/syn/gsw.sdc
SYNTH_BUILD    := $(BUILD)/syn

# ----------------------------------------------------------------------------
# ASAP7 slow corner
# ----------------------------------------------------------------------------
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
ASAP7_MACROS   := fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
                  fakeram7_128x64 fakeram_512x8

export SYNTH_LIBS       := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz \
                             INVBUF_RVT_SS_nldm_220122.lib.gz \
                             OA_RVT_SS_nldm_211120.lib.gz \
                             SEQ_RVT_SS_nldm_220123.lib \
                             SIMPLE_RVT_SS_nldm_211120.lib.gz, \
                             $(ASAP7_LIB_DIR)/asap7sc7p5t_$(group))
export SYNTH_MACRO_LIBS := $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
export SYNTH_LEFS       := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                           $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                           $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
export SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
export SYNTH_DEFINES    := GSW_RAM_MACROS
export SYNTH_THREADS    ?= 4

# ----------------------------------------------------------------------------
# Aim and buffering
# ----------------------------------------------------------------------------
# The timing report of synthesis counts every net unbuffered and its wire by
# fan-out alone. The slices are built for a period some 12% shorter than the
# clock, with nets of more than 16 readers buffered in the netlist, so the
# report meets the clock as well as the layout estimate does. Both are still
# timed at the clock of gsw.sdc.
SYNTH_AIM_PS     := 1950
SYNTH_MAX_FANOUT := 16
synth_aim         = $(pre_place) SYNTH_AIM_PS=$(SYNTH_AIM_PS) SYNTH_MAX_FANOUT=$(SYNTH_MAX_FANOUT)

# The reset net stays unbuffered until placement, so synthesis and placement
# read gsw.sdc without its recovery and removal checks.
pre_place         = GSW_RESET_UNBUFFERED=1

.PHONY: synth $(addprefix synth-,$(SYNTH_SLICES))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# Every slice is run before the result is judged, so one failure still leaves
# the figures of the others.
synth:
	@mkdir -p $(SYNTH_BUILD)
	@status=0; \
	for top in $(SYNTH_SLICES); do \
	  $(synth_aim) $(SYNTH_RUN) $(ROOT)/rtl/$$top.f $$top $(SYNTH_SDC) $(SYNTH_BUILD)/$$top \
	    > /dev/null || status=1; \
	done; \
	cat $(SYNTH_BUILD)/*/summary.txt 2>/dev/null; \
	exit $$status

$(addprefix synth-,$(SYNTH_SLICES)): synth-%:
	@$(synth_aim) $(SYNTH_RUN) $(ROOT)/rtl/$*.f $* $(SYNTH_SDC) $(SYNTH_BUILD)/$*
