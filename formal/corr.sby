[tasks]
channel_once
one_generation
dump_spacing
dump_order

[options]
mode prove
timeout 480
dump_spacing: depth 3
dump_order: depth 3

[engines]
channel_once: abc pdr
one_generation: abc pdr
dump_spacing: smtbmc yices
dump_order: smtbmc yices

[script]
read_slang --top chp_corr_formal chp_pkg.sv chp_regs_pkg.sv chp_sample_if.sv chp_time_if.sv chp_cfg_if.sv chp_commit_if.sv chp_rate_if.sv chp_stream_if.sv chp_csr_if.sv chp_corr_slot_invariant_checker.sv chp_corr_dump_invariant_checker.sv chp_corr_dump_spacing_checker.sv chp_corr_dump_drain_checker.sv chp_corr_formal_env.sv chp_corr_formal_code_env.sv chp_corr_formal.sv chp_corr_pkg.sv chp_corr_code.sv chp_corr_weight.sv chp_corr_pick.sv chp_corr_datapath.sv chp_corr_control.sv chp_corr_slot_copies.sv chp_corr_ring.sv chp_corr_slice.sv chp_corr_slots.sv chp_ram_1p.sv chp_corr_collector.sv chp_corr_events.sv chp_corr_latch.sv chp_corr_csr.sv chp_corr.sv 
prep -top chp_corr_formal
flatten

# Cut the code phase and start sample datapaths to free values
cutpoint w:dut.now w:*slice_unit.start_hit w:*slice_unit.arm_refused
cutpoint w:*slice_unit.chip_carry w:*slice_unit.wrap

# Bound the code period only where the order of dumps depends on it
channel_once: chformal -assume -remove c:*code_period_bound
one_generation: chformal -assume -remove c:*code_period_bound

# Split the order proof in two. dump_spacing proves how far apart a channel's dumps leave its slice,
# and dump_order takes that as given at the collector, with the dumps themselves cut free.
channel_once: chformal -assume -remove c:*dump_spacing_assumed
one_generation: chformal -assume -remove c:*dump_spacing_assumed
dump_spacing: chformal -assume -remove c:*dump_spacing_assumed
dump_order: cutpoint w:*slice_unit.dump_valid w:*slice_unit.flush_valid

# Keep one invariant per task. The two order tasks prove a conjunction of the invariant and the
# lemmas that make it inductive, as one property, because abc pdr proves each property on its own.
channel_once: chformal -assert -remove c:*dump_under_one_generation c:*dump_consumed_in_order c:*dump_held_once c:*dump_spacing c:*dump_order_inductive
one_generation: chformal -assert -remove c:*sample_reaches_channel_once c:*dump_consumed_in_order c:*dump_held_once c:*dump_spacing c:*dump_order_inductive
dump_spacing: chformal -assert -remove c:*sample_reaches_channel_once c:*dump_under_one_generation c:*dump_consumed_in_order c:*dump_held_once c:*dump_order_inductive
dump_order: chformal -assert -remove c:*sample_reaches_channel_once c:*dump_under_one_generation c:*dump_consumed_in_order c:*dump_held_once c:*dump_spacing

# Drop logic that reaches no property
memory_map
opt -full
splitcells
opt_clean -purge
opt -full
splitcells
opt_clean -purge
stat

[files]
../rtl/pkg/chp_pkg.sv
../rtl/pkg/chp_regs_pkg.sv
../rtl/if/chp_sample_if.sv
../rtl/if/chp_time_if.sv
../rtl/if/chp_cfg_if.sv
../rtl/if/chp_commit_if.sv
../rtl/if/chp_rate_if.sv
../rtl/if/chp_stream_if.sv
../rtl/if/chp_csr_if.sv
../formal/chp_corr_slot_invariant_checker.sv
../formal/chp_corr_dump_invariant_checker.sv
../formal/chp_corr_dump_spacing_checker.sv
../formal/chp_corr_dump_drain_checker.sv
../formal/chp_corr_formal_env.sv
../formal/chp_corr_formal_code_env.sv
../formal/chp_corr_formal.sv
../rtl/corr/chp_corr_pkg.sv
../rtl/corr/chp_corr_code.sv
../rtl/corr/chp_corr_weight.sv
../rtl/corr/chp_corr_pick.sv
../rtl/corr/chp_corr_datapath.sv
../rtl/corr/chp_corr_control.sv
../rtl/corr/chp_corr_slot_copies.sv
../rtl/corr/chp_corr_ring.sv
../rtl/corr/chp_corr_slice.sv
../rtl/corr/chp_corr_slots.sv
../rtl/common/chp_ram_1p.sv
../rtl/corr/chp_corr_collector.sv
../rtl/corr/chp_corr_events.sv
../rtl/corr/chp_corr_latch.sv
../rtl/corr/chp_corr_csr.sv
../rtl/corr/chp_corr.sv
