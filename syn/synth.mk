# Synthesis and early timing

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := $(BUILD_DIR)/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_UNITS := rx ptp prs psfp frer qm tas pre tx csr fdb bm

syn_params = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(shell cat $(1)))))

# Units that use another unit's modules
SYN_EXTRA_rx := rtl/ptp/wts_ptp_time_add.v
SYN_EXTRA_tx := rtl/ptp/wts_ptp_time_add.v

syn_unit_files = $(abspath $(wildcard rtl/common/*.v rtl/$(1)/*.v) $(SYN_EXTRA_$(1)))

# Yosys runs with TMPDIR=/tmp because its ABC hangs on a long temporary
# path. The flow runs serially because its synthesis rule has two targets,
# which a parallel make would build twice at once. SYN_CORES sets the
# threads of the flow's own steps.
SYN_CORES ?= 2
SYN_FLOW = TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES)
syn_query = $$($(SYN_FLOW) -s print-$(1) | sed 's/^$(1): //')

# Time one synthesized design, $(1) its name and $(2) its work folder. sta
# times the netlist as written, then openroad times it again after
# buffering its high-fanout nets.
syn_timing = export WTS_PRE_PLACEMENT=1 SYN_TOP=$(1) SYN_REPORT_DIR=$(2) \
    SYN_SDC=$(CURDIR)/syn/constraint.sdc \
    SYN_NETLIST=$(2)/results/asap7/$(1)/base/1_2_yosys.v \
    SYN_ODB=$(2)/results/asap7/$(1)/base/1_synth.odb \
    SYN_LIBS="$(call syn_query,LIB_FILES)" \
    SYN_DONT_USE="$(call syn_query,DONT_USE_CELLS)"; \
  sta -no_init -no_splash -exit syn/timing.tcl > $(2)/sta.log 2>&1 \
    || { tail -n 20 $(2)/sta.log; exit 1; }; \
  openroad -no_init -no_splash -exit syn/timing.tcl > $(2)/openroad.log 2>&1 \
    || { tail -n 20 $(2)/openroad.log; exit 1; }

syn_result = paste $(2)/synth.txt $(2)/buffered.txt \
  | awk '{printf "%-10s %8d %7d %6d %9.1f %11.1f %9.1f %11.1f\n", "$(1)", $$1, $$2, $$3, $$4, $$5, $$9, $$10}'

SYN_HEADER := printf '%-10s %8s %7s %6s %9s %11s %9s %11s\n' \
  design cells flops macros wns tns buf_wns buf_tns

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS))

# The full design is mapped module by module. Hierarchical synthesis keeps
# every module above SYN_KEEP_SIZE gate equivalents, and syn/share.tcl maps
# the copies of a repeated module once, so Yosys holds one stream front end
# instead of 24.
SYN_KEEP_SIZE ?= 1000
SYN_HIERARCHY = SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=$(SYN_KEEP_SIZE) \
  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/share.tcl

# Synthesize the full design at full size
synth:
	@mkdir -p $(SYN_DIR)/full
	@echo "synth: wts_top at $(call syn_params,rtl/wts_full.f), log $(SYN_DIR)/full/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_DIR)/full) $(SYN_HIERARCHY) synth \
	  > $(SYN_DIR)/full/flow.log 2>&1 || { tail -n 30 $(SYN_DIR)/full/flow.log; exit 1; }
	@echo "synth: timing wts_top at the slow corner"
	@$(call syn_timing,wts_top,$(SYN_DIR)/full)
	@$(SYN_HEADER); $(call syn_result,wts_top,$(SYN_DIR)/full)

# Synthesize each unit alone at layout size
synth-units: $(addprefix synth-,$(SYN_UNITS))
	@$(SYN_HEADER); $(foreach unit,$(SYN_UNITS),$(call syn_result,wts_$(unit),$(SYN_DIR)/$(unit));)

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYN_DIR)/$*
	@echo "synth: wts_$* at $(call syn_params,rtl/wts_layout.f), log $(SYN_DIR)/$*/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_DIR)/$*) DESIGN_NAME=wts_$* \
	  VERILOG_FILES='$(call syn_unit_files,$*)' \
	  VERILOG_TOP_PARAMS='$(call syn_params,rtl/wts_layout.f)' synth \
	  > $(SYN_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(SYN_DIR)/$*/flow.log; exit 1; }
	@echo "synth: timing wts_$* at the slow corner"
	@$(call syn_timing,wts_$*,$(SYN_DIR)/$*)
	@echo "synth: $$($(call syn_result,wts_$*,$(SYN_DIR)/$*))"

# Count the flop bits of every module instance of a unit at layout size.
# Yosys elaborates the RTL and infers registers without mapping, so flops
# that synthesis would remove as unused are still counted.
syn_flop_params = $(patsubst -G%,-G %,$(filter -G%,$(shell cat rtl/wts_layout.f)))
syn_flop_script = read_slang --keep-hierarchy -I rtl/include $(syn_flop_params) \
  --top wts_$(1) $(call syn_unit_files,$(1)); hierarchy -top wts_$(1); proc; opt -fast; \
  memory; opt_clean; tee -q -o $(SYN_DIR)/$(1)/flops.txt stat -width

.PHONY: $(addprefix flops-,$(SYN_UNITS))

$(addprefix flops-,$(SYN_UNITS)): flops-%:
	@mkdir -p $(SYN_DIR)/$*
	@echo "flops: wts_$* at $(call syn_params,rtl/wts_layout.f)"
	@TMPDIR=/tmp yosys -q -l $(SYN_DIR)/$*/flops.log -p '$(call syn_flop_script,$*)' \
	  || { tail -n 20 $(SYN_DIR)/$*/flops.log; exit 1; }
	@awk '/^=== / { name = ($$2 == "design") ? "" : $$2 } \
	  name != "" && $$2 ~ /^\$$_?(s?dff|adff|dlatch)[a-z]*_[0-9]+$$/ { \
	    n = split($$2, part, "_"); bits[name] += $$1 * part[n] } \
	  END { for (m in bits) if (bits[m] > 0) printf "%8d %s\n", bits[m], m }' \
	  $(SYN_DIR)/$*/flops.txt | sort -k2 > $(SYN_DIR)/$*/flops_by_module.txt
	@echo "flops: $$(awk '$$2 !~ /wts_ram_/ { s += $$1 } END { print s }' \
	  $(SYN_DIR)/$*/flops_by_module.txt) flop bits outside the RAM models," \
	  "per module in $(SYN_DIR)/$*/flops_by_module.txt"
