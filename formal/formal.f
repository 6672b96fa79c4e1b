rtl/pkg/chp_pkg.sv
rtl/pkg/chp_regs_pkg.sv
rtl/if/chp_sample_if.sv
rtl/if/chp_time_if.sv
rtl/if/chp_cfg_if.sv
rtl/if/chp_commit_if.sv
rtl/if/chp_rate_if.sv
rtl/if/chp_stream_if.sv
rtl/if/chp_csr_if.sv
rtl/common/chp_ram_1p.sv
-f rtl/corr/corr.f
formal/chp_corr_slot_invariant_checker.sv
formal/chp_corr_dump_invariant_checker.sv
formal/chp_corr_dump_spacing_checker.sv
formal/chp_corr_dump_drain_checker.sv
formal/chp_corr_formal_env.sv
formal/chp_corr_formal_code_env.sv
formal/chp_corr_formal.sv
formal/chp_snapshot_owner_checker.sv
formal/chp_snapshot_formal_env.sv
formal/chp_snapshot_formal.sv
