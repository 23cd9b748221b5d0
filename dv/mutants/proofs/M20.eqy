# M20, reset value of the owed aging visits

# The engine starts no job before the sweep flag of wts_fdb rises, and that
# flag is cleared by the same reset, so compare the engine with the flag as a
# reset flop
[gold]
read_verilog -I rtl/include rtl/fdb/wts_fdb_hash.v rtl/fdb/wts_fdb_learn_queue.v rtl/fdb/wts_fdb_age_timer.v rtl/fdb/wts_fdb_update.v dv/mutants/proofs/wts_fdb_update_env.v
prep -flatten -top wts_fdb_update_env
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_verilog -I gate/rtl/include gate/rtl/fdb/wts_fdb_hash.v gate/rtl/fdb/wts_fdb_learn_queue.v gate/rtl/fdb/wts_fdb_age_timer.v gate/rtl/fdb/wts_fdb_update.v dv/mutants/proofs/wts_fdb_update_env.v
prep -flatten -top wts_fdb_update_env
memory_map
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

# Keep the aging state and the sweep flag inside the partitions
[match wts_fdb_update_env]
gold-nomatch /.*u_age_timer\.(owed|visit_owed|running)/
gold-nomatch /.*age_owed/
gold-nomatch /.*idle_start/
gold-nomatch /u_update\.(engine_read|start_age|start_learn|start_mgmt|age_taken|learn_pop)/
gold-nomatch /.*init_done/

# Prove the engine start together with its users, so that they see the flag
[partition wts_fdb_update_env]
merge /(engine_read|u_update\.u_learn_queue\.pop|u_update\.u_age_timer\.visit_taken)/

[strategy induction]
use sat
depth 4

[strategy pdr]
use sby
engine abc pdr
