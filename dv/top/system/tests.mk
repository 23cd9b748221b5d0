# System tests on the whole switch, in the build of the top-level tests
# (dv/top/tests.mk)

# A failed assertion does not stop the run, so the test still reports its own checks
define SYSTEM_TEST
WTS_TESTS += system_$(1)
system_$(1)_TOP := tb_wts_system
system_$(1)_SRCS := $(TOP_TB_SRCS)
system_$(1)_FLAGS := $(TOP_TB_FLAGS)
system_$(1)_BUILD := $(TOP_BUILD)
system_$(1)_ARGS := +system +test=$(1) $(2) +verilator+error+limit+100
endef

# Line rate and traffic through resets and exhaustion, each on its own seed. The
# express and preemptable line-rate tests run half the traffic of make
# linerate, to keep CI short. The run with gate lists keeps the full 200,000
# cycles, because over a shorter run the start and end of its traffic move the
# MAC busy share of a 2.5 Gb/s port by more than its 2 % bound.
SYSTEM_LINERATE_CYCLES := 100000
$(eval $(call SYSTEM_TEST,linerate,+seed=11 +run_cycles=$(SYSTEM_LINERATE_CYCLES) +max_cycles=1500000))
$(eval $(call SYSTEM_TEST,linerate_pmac,+seed=12 +run_cycles=$(SYSTEM_LINERATE_CYCLES) +max_cycles=1500000))
$(eval $(call SYSTEM_TEST,linerate_gcl,+seed=13 +run_cycles=200000 +max_cycles=2500000))
# Two runs, without and with gate lists, take about six minutes on a loaded machine
system_linerate_gcl_TIME_LIMIT := 1500
# Line rate with 65-byte frames on every stream, the worst case of the receive staging
$(eval $(call SYSTEM_TEST,linerate_65,+seed=14 +run_cycles=50000 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,cells,+seed=21 +max_cycles=1500000))
$(eval $(call SYSTEM_TEST,core_reset,+seed=31 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,port_reset,+seed=32 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,split_exhaust,+seed=41 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,split_hold,+seed=42 +max_cycles=1500000))
$(eval $(call SYSTEM_TEST,headroom,+seed=51 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,sched_bulk,+seed=52 +max_cycles=1000000))
$(eval $(call SYSTEM_TEST,sid_linerate,+seed=53 +max_cycles=1000000))

# Management interface, register map, interrupts, initialization and counter reads
$(eval $(call SYSTEM_TEST,axil,+seed=61 +max_cycles=400000))
$(eval $(call SYSTEM_TEST,reg_map,+seed=62 +max_cycles=400000))
$(eval $(call SYSTEM_TEST,irq,+seed=63 +max_cycles=600000))
$(eval $(call SYSTEM_TEST,init,+seed=64 +max_cycles=600000))
$(eval $(call SYSTEM_TEST,counter_read,+seed=65 +max_cycles=400000))

# Cut-through at minimum size and line rate, and management accesses under full event load
$(eval $(call SYSTEM_TEST,ct_walker,+seed=71 +max_cycles=800000))
$(eval $(call SYSTEM_TEST,mgmt_bound,+seed=72 +max_cycles=800000))
# One receive counter read back to back while 64-byte frames and runts fill every port
$(eval $(call SYSTEM_TEST,counter_flood,+seed=73 +max_cycles=800000))

# Register and table tests of the csr, under their own names
define SYSTEM_NAMED_TEST
WTS_TESTS += $(1)
$(1)_TOP := tb_wts_system
$(1)_SRCS := $(TOP_TB_SRCS)
$(1)_FLAGS := $(TOP_TB_FLAGS)
$(1)_BUILD := $(TOP_BUILD)
$(1)_ARGS := +system +test=$(1) $(2) +verilator+error+limit+100
endef

$(eval $(call SYSTEM_NAMED_TEST,csr_top_regs,+seed=1 +max_cycles=2000000))
$(eval $(call SYSTEM_NAMED_TEST,top_table_reset,+seed=1 +max_cycles=1000000))
