# Top-level and system tests on the whole switch. Every one of them runs in
# one build of the full configuration, the testbench tb_wts_system, and picks
# its test with +test (and +system for a system test). Units that are still
# being written may warn, which the lint target reports, so warnings do not
# stop this build.

TOP_ENV_SRCS := dv/top/env/wts_env_pkg.sv dv/top/env/wts_model_pkg.sv dv/top/env/wts_bench_pkg.sv \
  dv/top/tests/wts_top_tests_pkg.sv dv/top/env/wts_mac_rx.sv dv/top/env/wts_merge_model.sv \
  dv/top/env/wts_axil_master.sv
TOP_ENV_SRCS += dv/top/env/wts_guard_band_chk.sv
TOP_TB_SRCS := -f rtl/wts_rtl.f $(wildcard dv/checkers/*.sv) dv/top/system/wts_system_chk.sv \
  $(TOP_ENV_SRCS) dv/top/system/wts_system_pkg.sv dv/top/system/tb_wts_system.sv
TOP_TB_FLAGS := -Wno-fatal +incdir+dv/top/tests +incdir+dv/top/system
TOP_BUILD := top_full

# name, seed and cycle limit of every test
TOP_TESTS := \
  smoke:1:200000 \
  unicast_learning:2:400000 \
  multicast_static:3:300000 \
  flood_unknown:4:300000 \
  station_move:5:300000 \
  aging:6:1200000 \
  vlan_filtering:7:300000 \
  vlan_edits:8:400000 \
  pcap_edits:9:600000 \
  rtag:10:400000 \
  max_sdu:11:400000 \
  rx_errors:12:400000 \
  drop_reasons:13:500000 \
  port_reset:14:400000 \
  core_reset:15:400000 \
  random_mixed:16:1500000 \
  preemption:17:1500000 \
  cut_through:18:400000 \
  one_step:19:600000 \
  one_step_step:20:400000 \
  gate_list:21:600000 \
  cbs:22:600000 \
  ct_aligned:23:300000 \
  ct_multicast:24:300000 \
  ct_small_sdu:25:500000 \
  counters_linerate:26:600000 \
  table_race:27:600000 \
  buffer_full:28:900000 \
  repl_full:29:300000 \
  port_down:30:300000 \
  express_all_ports:31:300000 \
  sched_pools:32:600000 \
  rx_preemption:33:300000 \
  psfp_gates:34:400000 \
  psfp_meters:35:400000 \
  frer_random:42:2500000 \
  frer_wrap:43:600000 \
  psfp_frer_random:44:2500000 \
  split_recovery:45:1500000

# Cut-through multicast against busy, stopped and failing cases
TOP_TESTS += ct_mcast_busy:36:400000 ct_mcast_stall:37:400000 ct_mcast_fcs:38:400000

# Time steps, long lists and preemption under a gate list
TOP_TESTS += sched_steps:39:900000 sched_long_open:40:1500000 sched_pmac_close:41:900000

# Random lists and traffic against the gate model, the guard band and the exact next close
TOP_TESTS += sched_random:46:1200000

# Receive staging and output FIFOs: all 24 streams at one beat under cut-through, and stored
# broadcasts against MACs that burst as the transmit contract allows. Latent error resets.
TOP_TESTS += ct_aligned_streams:47:300000 ct_multicast_streams:48:300000
TOP_TESTS += stored_bcast_bursts:49:1500000 frer_latent_reset:50:1500000

# Port reset requests withdrawn during a MAC stall or on an idle port, and the cut-through
# latency at every speed
TOP_TESTS += port_reset_withdraw:57:300000 port_reset_pulse:58:300000 port_reset_idle:59:300000
# Port reset requests withdrawn while a prefetched or opened copy waits for its gate
TOP_TESTS += port_reset_held:71:300000
TOP_TESTS += ct_latency_1g:60:200000 ct_latency_2g5:61:200000 ct_latency_5g:62:200000 \
  ct_latency_10g:63:200000
# One cut-through frame at a time between idle ports at 1, 2.5, 5 and 10 Gb/s
TOP_TESTS += ct_start_speeds:70:2500000

# Port reset requests that meet a copy held for its gate, an express prefetch or an opened
# cut-through copy, each on three seeds
TOP_TESTS += port_reset_held_pf:76:500000 port_reset_held_pf_2:176:500000 \
  port_reset_held_pf_3:276:500000
TOP_TESTS += port_reset_held_ct:77:900000 port_reset_held_ct_2:177:900000 \
  port_reset_held_ct_3:277:900000
$(foreach t,port_reset_held_ct port_reset_held_ct_2 port_reset_held_ct_3,$(eval top_$(t)_TIME_LIMIT := 1200))

# Port reset requests withdrawn while an express copy is held for its gate behind a stalled
# preemptable frame, the copy stored or cut through, against the express target at the opening
TOP_TESTS += port_reset_held_again_pf:80:400000 port_reset_held_again_ct:81:500000

# Cut-through express copies committed while a frame of another express class holds their
# stream, against the express target at the opening
TOP_TESTS += express_ct_busy:84:400000

define TOP_TEST_RULE
WTS_TESTS += top_$(1)
top_$(1)_TOP := tb_wts_system
top_$(1)_SRCS := $(TOP_TB_SRCS)
top_$(1)_FLAGS := $(TOP_TB_FLAGS)
top_$(1)_BUILD := $(TOP_BUILD)
top_$(1)_OPT := -O1
top_$(1)_ARGS := +test=$(1) +seed=$(2) +max_cycles=$(3)
endef

$(foreach t,$(TOP_TESTS),$(eval $(call TOP_TEST_RULE,$(word 1,$(subst :, ,$(t))),$(word 2,$(subst :, ,$(t))),$(word 3,$(subst :, ,$(t))))))

# The test class and the testbench include their parts, which are no sources
# of their own
$(SIM_DIR)/$(TOP_BUILD)/sim: $(wildcard dv/top/tests/*.svh dv/top/system/*.svh)

# Two aging periods of 1 ms take about 770,000 cycles, several minutes on a
# loaded machine. The unit test fdb_aging checks the same aging rules, so this
# run belongs to make test-long.
top_aging_TIME_LIMIT := 1800
top_aging_LONG := 1

# Cut-through frames at 1, 2.5 and 5 Gb/s to MACs at the edge of the transmit contract, under
# stored and multicast load on every read port. Both tests judge every copy that underruns
# themselves, so the checker's stop at the first one is turned off.
$(eval $(call TOP_TEST_RULE,ct_start_margin,71,3000000))
top_ct_start_margin_ARGS += +tx_allow_underrun
top_ct_start_speeds_ARGS += +tx_allow_underrun
top_ct_start_margin_TIME_LIMIT := 1500
# Every underrun copy of top_ct_start_speeds waits out a drain of 60,000 cycles
top_ct_start_speeds_TIME_LIMIT := 1800

# Runs of two to four minutes of CPU time with coverage, several times that on a loaded machine
top_buffer_full_TIME_LIMIT := 1200
top_sched_pools_TIME_LIMIT := 1200
top_stored_bcast_bursts_TIME_LIMIT := 1200

# The random recovery and Qci tests and the long schedule tests take three to
# five minutes on a loaded machine
top_frer_random_TIME_LIMIT := 1500
top_split_recovery_TIME_LIMIT := 1500
top_psfp_frer_random_TIME_LIMIT := 1500
top_sched_long_open_TIME_LIMIT := 1500
top_sched_pmac_close_TIME_LIMIT := 1500
top_sched_random_TIME_LIMIT := 1500
top_frer_latent_reset_TIME_LIMIT := 1500

# Random lists on one seed in make test and twelve more in make test-long, and the release
# faults of the egress path: waiting bytes under a bursting MAC, preemptable starts at a close,
# class map changes, prefetch choice changes, frames that can never leave, and a 1 ms cycle
# with a 900 us window. These follow the rule above, so they register themselves.
SCHED_RANDOM_LONG := $(foreach n,1 2 3 4 5 6 7 8 9 10,sched_random_long_$(n))
SCHED_RELEASE_TESTS := sched_random_2:147:1200000 sched_random_3:248:1200000 \
  $(foreach n,1 2 3 4 5 6 7 8 9 10,sched_random_long_$(n):$(shell echo $$((1000 + 37 * $(n)))):1200000) \
  sched_mac_burst:50:600000 sched_pmac_start:51:400000 sched_map_change:52:600000 \
  sched_prefetch_change:53:500000 tx_overrun:54:500000 sched_long_cycle:55:900000
$(foreach t,$(SCHED_RELEASE_TESTS),$(eval $(call TOP_TEST_RULE,$(word 1,$(subst :, ,$(t))),$(word 2,$(subst :, ,$(t))),$(word 3,$(subst :, ,$(t))))))
$(foreach t,sched_random_2 sched_random_3 $(SCHED_RANDOM_LONG),$(eval top_$(t)_TIME_LIMIT := 1500))
$(foreach t,sched_random_2 sched_random_3 $(SCHED_RANDOM_LONG),$(eval top_$(t)_LONG := 1))
top_sched_long_cycle_TIME_LIMIT := 1500
top_sched_map_change_TIME_LIMIT := 900

# Window limits of the operational maximum SDU: a head longer than every window of its class, a
# window joined across the cycle end, and OPER_MAX_SDU of every class
$(eval $(call TOP_TEST_RULE,sched_window_sdu,56,600000))

# Recovery and drop counters read back to back under full event load, run as system tests
define COUNTER_FLOOD_TEST
WTS_TESTS += system_$(1)
system_$(1)_TOP := tb_wts_system
system_$(1)_SRCS := $(TOP_TB_SRCS)
system_$(1)_FLAGS := $(TOP_TB_FLAGS)
system_$(1)_BUILD := $(TOP_BUILD)
system_$(1)_ARGS := +system +test=$(1) $(2) +verilator+error+limit+100
endef

$(eval $(call COUNTER_FLOOD_TEST,counter_flood_frer,+seed=74 +max_cycles=1500000))
$(eval $(call COUNTER_FLOOD_TEST,counter_flood_drop,+seed=75 +max_cycles=1000000))
