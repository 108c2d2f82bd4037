# ============================================================================
# pnr.mk : layout, equivalence and gate-level checks of the slices
# ============================================================================

PNR_CONFIG     := $(ROOT)/syn/pnr/config.mk
PNR_BUILD      := $(BUILD)/pnr
PNR_JOBS       ?= 1

export PNR_CORES ?= 3

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
# Both slices are past 40,000 cells after synthesis and have no size
# parameter, so each is laid out unit by unit. A repeated unit is laid out
# once, with its default parameters. Three buffer units stay past the limit
# at full size and are laid out at the reduced sizes below: the free maps with
# 128 rows a bank (73,000 cells at full size), the accounting with three of
# its eight partitions (96,000, and 48,000 with four) and the data banks with
# 128 of the 256 bits of a cell (44,000). A unit still past the limit is
# synthesized and reported, not laid out.
PNR_PORT_UNITS := gsw_dl_rx gsw_link_ctrl gsw_tl_rx gsw_tl_tx gsw_dl_tx
PNR_CORE_UNITS := gsw_buf_ing gsw_buf_sched gsw_buf_banks gsw_buf_free \
                  gsw_buf_link gsw_hdr_store gsw_buf_acct gsw_buf_discard \
                  gsw_qm_order gsw_qm_queues gsw_qm_link gsw_qm_fin_part \
                  gsw_egr_sched gsw_egr_read gsw_egr_end \
                  gsw_egr_epoch gsw_int_drain
PNR_UNITS      := $(PNR_PORT_UNITS) $(PNR_CORE_UNITS)

PNR_PARAMS_gsw_buf_free  := ROWS=128
PNR_PARAMS_gsw_buf_acct  := PARTS=3
PNR_PARAMS_gsw_buf_banks := CELL_BITS=128

pnr_slice = $(if $(filter $(1),$(PNR_PORT_UNITS)),gsw_port,gsw_core)

GATE_SLICES    := gsw_port gsw_core gsw_ctrl
GATE_BUILD     := $(BUILD)/gate
GATE_TEST      ?= mem_write
GATE_SEED      ?= 1

# The core netlist of make synth is reused where it is newer than every RTL
# source and synthesis setting, because the slice takes several minutes to
# synthesize.
GATE_NETLIST_gsw_core = $(shell netlist=$(SYNTH_BUILD)/gsw_core/netlist.v; \
  [ -f $$netlist ] && [ -z "$$(find $(ROOT)/rtl $(ROOT)/syn $(ROOT)/tools -type f \
  -newer $$netlist | head -n 1)" ] && echo $$netlist)

# Logic of the slices outside the units: each module below is synthesized
# with the units inside it left as empty boxes.
GLUE_MODULES   := gsw_port gsw_core gsw_buf gsw_qm
space          := $(subst ,, )
GLUE_BOXES_gsw_port := $(PNR_PORT_UNITS)
GLUE_BOXES_gsw_core := gsw_buf gsw_qm gsw_egr_sched gsw_egr_read gsw_egr_end \
                       gsw_egr_epoch gsw_int_drain
GLUE_BOXES_gsw_buf  := $(filter gsw_buf_% gsw_hdr_store,$(PNR_CORE_UNITS))
GLUE_BOXES_gsw_qm   := gsw_qm_order gsw_qm_queues gsw_qm_link gsw_qm_fin_part

.PHONY: pnr gate pnr-glue $(addprefix pnr-,$(PNR_UNITS)) $(addprefix gate-,$(GATE_SLICES))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# Every unit runs before the result is judged, so one failure still leaves
# the figures of the others.
pnr:
	@mkdir -p $(PNR_BUILD)
	@printf '%s\n' $(PNR_UNITS) | \
	  xargs -P $(PNR_JOBS) -I{} $(MAKE) --no-print-directory -s pnr-{} \
	  > $(PNR_BUILD)/units.log 2>&1 || true
	@$(MAKE) --no-print-directory -s gate > $(PNR_BUILD)/gate.log 2>&1 || true
	@$(ROOT)/syn/pnr/summary.sh $(PNR_BUILD) $(GATE_BUILD) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(pre_place) PNR_PARAMS="$(PNR_PARAMS_$*)" PNR_CELL_LIMIT=40000 \
	  $(PNR_RUN) $(ROOT)/rtl/$(call pnr_slice,$*).f $* $(PNR_CONFIG) $(PNR_BUILD)/$* \
	  > /dev/null || true
	@$(PNR_EQ_RUN) $(PNR_BUILD)/$* $* > /dev/null || true
	@cat $(PNR_BUILD)/$*/summary.txt $(PNR_BUILD)/$*/eq/verdict.txt

# The cell count leaves out the boxes themselves. Modules run one after
# another, so the summary keeps their order.
pnr-glue:
	@mkdir -p $(PNR_BUILD)/glue
	@for top in $(GLUE_MODULES); do \
	  $(MAKE) --no-print-directory -s pnr-glue-$$top; \
	done | tee $(PNR_BUILD)/glue/summary.txt

$(addprefix pnr-glue-,$(GLUE_MODULES)): pnr-glue-%:
	@$(pre_place) SYNTH_BLACKBOXES="$(GLUE_BOXES_$*)" SYNTH_THREADS=$(PNR_CORES) \
	  $(SYNTH_RUN) $(ROOT)/rtl/$(if $(filter gsw_port,$*),gsw_port,gsw_core).f $* $(SYNTH_SDC) \
	  $(PNR_BUILD)/glue/$* > /dev/null 2>&1 || true
	@cells=$$(awk '$$1 == "cells" {print $$2}' $(PNR_BUILD)/glue/$*/figures.txt 2>/dev/null); \
	boxes=$$(grep -cE '^ *($(subst $(space),|,$(GLUE_BOXES_$*))) ' $(PNR_BUILD)/glue/$*/netlist.v 2>/dev/null); \
	if [ -n "$$cells" ]; then \
	  printf '%-10s %7d cells outside %s\n' $* $$((cells - boxes)) "$(GLUE_BOXES_$*)"; \
	else \
	  printf '%-10s FAIL no synthesis\n' $*; \
	fi

# ----------------------------------------------------------------------------
# Gate-level tests
# ----------------------------------------------------------------------------
# Each slice runs as its netlist with the others at RTL, one after another.
# A slice without a netlist of make synth is synthesized as make synth does.
gate:
	@status=0; \
	for slice in $(GATE_SLICES); do \
	  $(MAKE) --no-print-directory -s gate-$$slice > /dev/null 2>&1 || status=1; \
	done; \
	cat $(addsuffix /summary.txt,$(addprefix $(GATE_BUILD)/,$(GATE_SLICES))) 2>/dev/null; \
	exit $$status

$(addprefix gate-,$(GATE_SLICES)): gate-%:
	@GATE_NETLIST="$(GATE_NETLIST_$*)" $(synth_aim) \
	  $(PNR_GATE_RUN) $(GATE_BUILD)/$* $* $(GATE_TEST) $(GATE_SEED)
