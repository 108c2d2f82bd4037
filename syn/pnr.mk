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
# 128 rows a bank (73,000 cells at full size), the accounting with four of its
# eight partitions (58,000) and the data banks with 128 of the 256 bits of a
# cell (44,000). A unit still past the limit is synthesized and reported, not
# laid out.
PNR_PORT_UNITS := gsw_dl_rx gsw_link_ctrl gsw_tl_rx gsw_tl_tx gsw_dl_tx
PNR_CORE_UNITS := gsw_buf_ing gsw_buf_sched gsw_buf_banks gsw_buf_free \
                  gsw_buf_link gsw_hdr_store gsw_buf_acct gsw_buf_discard \
                  gsw_qm_order gsw_qm_queues gsw_egr_sched gsw_egr_read \
                  gsw_int_drain
PNR_UNITS      := $(PNR_PORT_UNITS) $(PNR_CORE_UNITS)

PNR_PARAMS_gsw_buf_free  := ROWS=128
PNR_PARAMS_gsw_buf_acct  := PARTS=4
PNR_PARAMS_gsw_buf_banks := CELL_BITS=128

pnr_slice = $(if $(filter $(1),$(PNR_PORT_UNITS)),gsw_port,gsw_core)

.PHONY: pnr pnr-gate $(addprefix pnr-,$(PNR_UNITS))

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
	@$(MAKE) --no-print-directory -s pnr-gate > $(PNR_BUILD)/gate.log 2>&1 || true
	@$(ROOT)/syn/pnr/summary.sh $(PNR_BUILD) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@PNR_PARAMS="$(PNR_PARAMS_$*)" \
	  $(PNR_RUN) $(ROOT)/rtl/$(call pnr_slice,$*).f $* $(PNR_CONFIG) $(PNR_BUILD)/$* \
	  > /dev/null || true
	@$(PNR_EQ_RUN) $(PNR_BUILD)/$* $* > /dev/null || true
	@cat $(PNR_BUILD)/$*/summary.txt $(PNR_BUILD)/$*/eq/verdict.txt

pnr-gate:
	@$(PNR_GATE_RUN) $(PNR_BUILD)/gate
