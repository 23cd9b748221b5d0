# Top-level tests in the 4-port build of the switch testbench, with the layout parameters
# of rtl/wts_layout.f. Only tests that need this size run here, to keep the extra build cheap.

LAYOUT_BUILD := top_layout
LAYOUT_FLAGS := $(TOP_TB_FLAGS) $(filter -G%,$(shell cat rtl/wts_layout.f))

LAYOUT_TESTS := port_reset_stall:64:300000 port_reset_withdraw:65:300000 \
  ct_latency_1g:66:200000 ct_latency_2g5:67:200000 ct_latency_5g:68:200000 ct_latency_10g:69:200000 \
  port_reset_held_pf:78:500000 port_reset_held_again_pf:82:400000 port_reset_held_again_ct:83:500000 \
  express_ct_busy:86:400000 port_reset_opening:87:900000

define LAYOUT_TEST_RULE
WTS_TESTS += top_layout_$(1)
top_layout_$(1)_TOP := tb_wts_system
top_layout_$(1)_SRCS := $(TOP_TB_SRCS)
top_layout_$(1)_FLAGS := $(LAYOUT_FLAGS)
top_layout_$(1)_BUILD := $(LAYOUT_BUILD)
top_layout_$(1)_OPT := -O1
top_layout_$(1)_ARGS := +test=$(1) +seed=$(2) +max_cycles=$(3)
endef

$(foreach t,$(LAYOUT_TESTS),$(eval $(call LAYOUT_TEST_RULE,$(word 1,$(subst :, ,$(t))),$(word 2,$(subst :, ,$(t))),$(word 3,$(subst :, ,$(t))))))

$(SIM_DIR)/$(LAYOUT_BUILD)/sim: $(wildcard dv/top/tests/*.svh dv/top/system/*.svh)
