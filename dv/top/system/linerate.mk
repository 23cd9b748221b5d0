# Line-rate run with its figures
#
# The run uses the whole-switch build and the seeds of the line-rate system
# tests, with twice their traffic by default. LINERATE_CYCLES sets the length
# of the traffic phase, for example make linerate LINERATE_CYCLES=1000000.

LINERATE_CYCLES ?= 200000
LINERATE_VARIANTS := linerate linerate_pmac linerate_gcl linerate_65

linerate_args = $(filter +system +test=% +seed=%,$(system_$(1)_ARGS)) +run_cycles=$(LINERATE_CYCLES) \
  +max_cycles=$(shell echo $$(( 2 * $(LINERATE_CYCLES) + 1000000 )))

.PHONY: linerate
linerate: $(SIM_DIR)/$(TOP_BUILD)/sim
	@mkdir -p $(RESULT_DIR)
	@status=0; \
	$(foreach v,$(LINERATE_VARIANTS),\
	  scripts/run_test $(v) $(SIM_DIR)/$(TOP_BUILD)/sim $(RESULT_DIR) $(or $(SIM_SEED),name) $(call linerate_args,$(v)); \
	  sed -n '/^Line-rate figures/,/^$$/p' $(RESULT_DIR)/$(v).log; \
	  grep -qx PASS $(RESULT_DIR)/$(v).result || status=1;) \
	exit $$status
