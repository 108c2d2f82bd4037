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
# Both slices are past 40,000 cells after synthesis (port 67,000, buffer and
# queue 915,000) and have no size parameter, so each is laid out unit by unit.
# A repeated unit is laid out once, with its default parameters. The free
# maps decode every returned cell into all 8,192 map bits (218,000 cells at
# full size), so they are taken with one return a cycle (52,000 cells). A
# unit still past the limit is synthesized and reported, not laid out.
PNR_PORT_UNITS := gsw_dl_rx gsw_link_ctrl gsw_tl_rx gsw_tl_tx gsw_dl_tx
PNR_CORE_UNITS := gsw_buf_ing gsw_buf_sched gsw_buf_banks gsw_buf_free \
                  gsw_buf_link gsw_hdr_store gsw_buf_acct gsw_buf_discard \
                  gsw_qm_order gsw_qm_queues gsw_egr_sched gsw_egr_read \
                  gsw_int_drain
PNR_UNITS      := $(PNR_PORT_UNITS) $(PNR_CORE_UNITS)

PNR_PARAMS_gsw_buf_free := NUM_FREE=1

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
