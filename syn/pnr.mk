# Layout unit by unit

PNR_DIR := $(BUILD_DIR)/pnr
PNR_UNITS := ptp prs fdb frer qm pre bm rx psfp tas tx csr

# Reduced sizes of the units that are too large for the flow at layout
# size. Every other unit takes the layout parameters. One port is the
# smallest size of wts_tx.
PNR_PARAMS_bm := NUM_PORTS 2 NUM_CELLS 512
PNR_PARAMS_tx := NUM_PORTS 1

# Core utilization in percent, lower for units whose macros crowd the core
PNR_UTILIZATION ?= 40
PNR_UTILIZATION_prs := 25
PNR_UTILIZATION_bm := 20
PNR_UTILIZATION_csr := 25

# Flow settings of single units. Repair buffers on the nets that cross the
# macro array of wts_bm land on top of it, further from a free row than the
# default displacement of detailed placement.
PNR_FLOW_bm := DETAIL_PLACEMENT_ARGS='-max_displacement {3000 600}'

pnr_params = $(or $(PNR_PARAMS_$(1)),$(call syn_params,rtl/wts_layout.f))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),$(PNR_UTILIZATION))

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# Lay out every unit, then print one line per unit
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	scripts/pnr_summary $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: wts_$* at $(call pnr_params,$*), $(call pnr_utilization,$*) % utilization, log $(PNR_DIR)/$*/flow.log"
	@start=$$(date +%s); \
	  $(SYN_FLOW) WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=wts_$* \
	  VERILOG_FILES='$(call syn_unit_files,$*)' \
	  VERILOG_TOP_PARAMS='$(call pnr_params,$*)' \
	  CORE_UTILIZATION=$(call pnr_utilization,$*) $(PNR_FLOW_$*) finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "pnr: wts_$* failed"; exit 1; }; \
	  echo "pnr: wts_$* flow done ($$(( ($$(date +%s) - start) / 60 )) min)"
	@echo "pnr: reporting wts_$* at both corners"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(PNR_DIR)/$*) DESIGN_NAME=wts_$* \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_wts_report run \
	  > $(PNR_DIR)/$*/report.log 2>&1 || { tail -n 20 $(PNR_DIR)/$*/report.log; exit 1; }
	@scripts/pnr_summary $(PNR_DIR) $*
