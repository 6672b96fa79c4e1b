rtl/corr/chp_corr_pkg.sv
rtl/corr/chp_corr_code.sv
rtl/corr/chp_corr_weight.sv
rtl/corr/chp_corr_pick.sv
rtl/corr/chp_corr_datapath.sv
rtl/corr/chp_corr_control.sv
rtl/corr/chp_corr_slot_copies.sv
rtl/corr/chp_corr_ring.sv
rtl/corr/chp_corr_slice.sv
rtl/corr/chp_corr_slots.sv
rtl/corr/chp_corr_collector.sv
rtl/corr/chp_corr_events.sv
rtl/corr/chp_corr_latch.sv
rtl/corr/chp_corr_csr.sv
rtl/corr/chp_corr.sv
