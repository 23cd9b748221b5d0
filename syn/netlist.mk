# Gate-level runs of the layout netlist

NETLIST_DIR ?= $(BUILD_DIR)/netlist
NETLIST_PARAMS ?= $(call syn_params,rtl/wts_layout.f)
NETLIST_SYN_DIR := $(NETLIST_DIR)/syn
NETLIST := $(NETLIST_SYN_DIR)/results/asap7/wts_top/base/1_2_yosys.v
STDCELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS := $(wildcard rtl/asap7/*.v)

# Reset check settings, in core cycles
NETLIST_RESET_CYCLES ?= 8
NETLIST_KNOWN_CYCLE ?= 1
NETLIST_CHECK_CYCLES ?= 500

.PHONY: netlist netlist-synth netlist-reset netlist-reset-rtl netlist-test netlist-rtl

netlist:
	@status=0; \
	for step in netlist-reset netlist-test; do \
	  $(MAKE) --no-print-directory $$step || status=1; \
	done; \
	echo "netlist: reset check and switch test $$( ((status == 0)) && echo passed || echo failed)"; \
	exit $$status

# Synthesize the layout build as make synth does the full one
netlist-synth:
	@mkdir -p $(NETLIST_SYN_DIR)
	@echo "netlist: wts_top at $(NETLIST_PARAMS), log $(NETLIST_SYN_DIR)/flow.log"
	@TIMEFORMAT='%0R s'; time $(SYN_FLOW) WORK_HOME=$(abspath $(NETLIST_SYN_DIR)) $(SYN_HIERARCHY) \
	  VERILOG_TOP_PARAMS='$(NETLIST_PARAMS)' $(abspath $(NETLIST)) \
	  > $(NETLIST_SYN_DIR)/flow.log 2>&1 || { tail -n 30 $(NETLIST_SYN_DIR)/flow.log; exit 1; }
	@echo "netlist: $$(grep -c '_ASAP7_75t_R ' $(NETLIST)) standard cell and $$(grep -cE '^ *fake(ram|regfile)' $(NETLIST)) macro instances in $(NETLIST)"

# A missing netlist fails the runs, make netlist-synth writes it
$(NETLIST):
	@echo "netlist: $@ missing, run make netlist-synth first"; exit 1

# Reset from unknown state in Icarus with the cell models of the platform
netlist-reset: $(NETLIST)
	@mkdir -p $(NETLIST_DIR)/reset
	@echo "netlist: compiling $(NETLIST) for Icarus"
	@set -- $(NETLIST_PARAMS); while [ -n "$$2" ]; do params+=" -Ptb_wts_netlist_reset.$$1=$$2"; shift 2; done; \
	TIMEFORMAT='%0R s'; time iverilog -g2012 -o $(NETLIST_DIR)/reset/sim.vvp -s tb_wts_netlist_reset $$params \
	  $(NETLIST) $(MACRO_MODELS) $(STDCELL_MODELS) dv/netlist/tb_wts_netlist_reset.v \
	  > $(NETLIST_DIR)/reset/build.log 2>&1 || { tail -n 20 $(NETLIST_DIR)/reset/build.log; exit 1; }
	@echo "netlist: reset check, log $(NETLIST_DIR)/reset/run.log"
	@TIMEFORMAT='%0R s'; time vvp -n $(NETLIST_DIR)/reset/sim.vvp +reset_cycles=$(NETLIST_RESET_CYCLES) \
	  +known_cycle=$(NETLIST_KNOWN_CYCLE) +check_cycles=$(NETLIST_CHECK_CYCLES) \
	  > $(NETLIST_DIR)/reset/run.log 2>&1; \
	grep '^netlist reset:' $(NETLIST_DIR)/reset/run.log | grep -v 'release + [0-9]*, last'; \
	grep -q '^netlist reset: PASS' $(NETLIST_DIR)/reset/run.log

# The same reset check on the RTL, with no cell models
netlist-reset-rtl:
	@mkdir -p $(NETLIST_DIR)/reset_rtl
	@set -- $(NETLIST_PARAMS); while [ -n "$$2" ]; do params+=" -Ptb_wts_netlist_reset.$$1=$$2"; shift 2; done; \
	iverilog -g2012 -DWTS_NETLIST_RTL -DWTS_ASAP7_MACROS -I rtl/include -o $(NETLIST_DIR)/reset_rtl/sim.vvp \
	  -s tb_wts_netlist_reset $$params $(filter %.v,$(shell cat rtl/wts_rtl.f)) $(MACRO_MODELS) \
	  dv/netlist/tb_wts_netlist_reset.v > $(NETLIST_DIR)/reset_rtl/build.log 2>&1 \
	  || { grep -i error $(NETLIST_DIR)/reset_rtl/build.log | head -n 20; exit 1; }
	@vvp -n $(NETLIST_DIR)/reset_rtl/sim.vvp +reset_cycles=$(NETLIST_RESET_CYCLES) \
	  +known_cycle=$(NETLIST_KNOWN_CYCLE) +check_cycles=$(NETLIST_CHECK_CYCLES) \
	  > $(NETLIST_DIR)/reset_rtl/run.log 2>&1; \
	grep '^netlist reset:' $(NETLIST_DIR)/reset_rtl/run.log | grep -v 'release + [0-9]*, last'; \
	grep -q '^netlist reset: PASS' $(NETLIST_DIR)/reset_rtl/run.log

# Cell functions for Verilator, written from the Liberty files of the
# standard cells. Verilator takes no user primitives, so the platform's cell
# models are for Icarus only. The macros take the models in rtl/asap7.
NETLIST_CELLS := $(NETLIST_DIR)/asap7_cells.v

$(NETLIST_CELLS):
	@mkdir -p $(@D)
	@echo "netlist: cell functions from Liberty into $@"
	@libs=$$(echo $(call syn_query,LIB_FILES) | tr ' ' '\n' | grep -v '/fake'); \
	TMPDIR=/tmp $(YOSYS) -q -l $(NETLIST_DIR)/cells.log -p " \
	  $$(for lib in $$libs; do echo "read_liberty -ignore_miss_func $$lib;"; done) \
	  write_verilog -noattr $@" || { rm -f $@; tail -n 20 $(NETLIST_DIR)/cells.log; exit 1; }

# Verilator build of the switch testbench on the netlist, or on the RTL
NETLIST_TB_SRCS := $(TOP_ENV_SRCS) dv/netlist/wts_netlist_tests_pkg.sv dv/netlist/tb_wts_netlist.sv
NETLIST_TB_FLAGS = --binary --timing --assert --x-assign unique --x-initial unique \
  --output-groups 0 -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include +incdir+dv/top/tests \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 -MAKEFLAGS --file=$(CURDIR)/scripts/sim_build.mk \
  --top-module tb_wts_netlist -o sim

netlist_build = mkdir -p $(SIM_DIR)/$(1) && echo "build: $(1) (tb_wts_netlist), log $(SIM_DIR)/$(1)/build.log" && \
  rm -f $(SIM_DIR)/$(1)/sim && set -- $(NETLIST_PARAMS) && \
  while [ -n "$$2" ]; do params+=" -G$$1=$$2"; shift 2; done && \
  TIMEFORMAT='build: $(1) took %0R s'; \
  time $(VERILATOR) --build-jobs $(SIM_BUILD_JOBS) $(NETLIST_TB_FLAGS) --Mdir $(SIM_DIR)/$(1) $$params \
    $(2) $(NETLIST_TB_SRCS) > $(SIM_DIR)/$(1)/build.log 2>&1 \
  || { grep -E '%Error' $(SIM_DIR)/$(1)/build.log | head -n 20; rm -f $(SIM_DIR)/$(1)/sim; exit 1; }

NETLIST_TEST_ARGS := +seed=1 +max_cycles=400000

$(SIM_DIR)/netlist_gates/sim: $(NETLIST) $(NETLIST_CELLS) $(MACRO_MODELS) $(NETLIST_TB_SRCS)
	@$(call netlist_build,netlist_gates,$(NETLIST) $(NETLIST_CELLS) $(MACRO_MODELS))

$(SIM_DIR)/netlist_rtl/sim: $(filter %.v,$(shell cat rtl/wts_rtl.f)) $(wildcard rtl/include/*.vh) $(MACRO_MODELS) $(NETLIST_TB_SRCS)
	@$(call netlist_build,netlist_rtl,-DWTS_NETLIST_RTL -DWTS_ASAP7_MACROS -f rtl/wts_rtl.f $(MACRO_MODELS))

# A gate-level run takes far longer than the tests of make test
netlist-test: $(SIM_DIR)/netlist_gates/sim
	@mkdir -p $(RESULT_DIR)
	@WTS_TEST_TIME_LIMIT=7200 scripts/run_test netlist_gates $(SIM_DIR)/netlist_gates/sim $(RESULT_DIR) \
	  $(SIM_SEED) $(NETLIST_TEST_ARGS)
	@grep -qx PASS $(RESULT_DIR)/netlist_gates.result

# The same bench on the RTL at layout size, to tell a bench fault from a netlist fault
netlist-rtl: $(SIM_DIR)/netlist_rtl/sim
	@mkdir -p $(RESULT_DIR)
	@scripts/run_test netlist_rtl $(SIM_DIR)/netlist_rtl/sim $(RESULT_DIR) $(SIM_SEED) $(NETLIST_TEST_ARGS)
	@grep -qx PASS $(RESULT_DIR)/netlist_rtl.result
