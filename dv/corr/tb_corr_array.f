rtl/pkg/chp_pkg.sv
rtl/pkg/chp_regs_pkg.sv
rtl/if/chp_sample_if.sv
rtl/if/chp_time_if.sv
rtl/if/chp_stream_if.sv
rtl/if/chp_rate_if.sv
rtl/if/chp_cfg_if.sv
rtl/if/chp_commit_if.sv
rtl/if/chp_csr_if.sv
rtl/common/chp_ram_check_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/corr/corr.f
rtl/common/chp_ram_1p_checker.sv
rtl/corr/chp_corr_checker.sv
rtl/corr/chp_corr_slice_checker.sv
formal/chp_corr_dump_invariant_checker.sv
dv/corr/tb_corr_array.sv
