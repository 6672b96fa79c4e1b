[tasks]
owner

[options]
mode prove
timeout 480
depth 4

[engines]
smtbmc yices

[script]
read_slang --top chp_snapshot_formal chp_pkg.sv chp_regs_pkg.sv chp_sample_if.sv chp_time_if.sv chp_snapshot_if.sv chp_export_if.sv chp_csr_if.sv chp_ram_1p.sv chp_fifo.sv chp_snapshot.sv chp_snapshot_owner_checker.sv chp_snapshot_formal_env.sv chp_snapshot_formal.sv
prep -top chp_snapshot_formal
flatten

# Drop logic that reaches no property
memory_map
opt -full
opt_clean -purge
stat

[files]
../rtl/pkg/chp_pkg.sv
../rtl/pkg/chp_regs_pkg.sv
../rtl/if/chp_sample_if.sv
../rtl/if/chp_time_if.sv
../rtl/if/chp_snapshot_if.sv
../rtl/if/chp_export_if.sv
../rtl/if/chp_csr_if.sv
../rtl/common/chp_ram_1p.sv
../rtl/common/chp_fifo.sv
../rtl/snapshot/chp_snapshot.sv
../formal/chp_snapshot_owner_checker.sv
../formal/chp_snapshot_formal_env.sv
../formal/chp_snapshot_formal.sv
