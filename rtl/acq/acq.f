rtl/acq/chp_acq_fft_pkg.sv
rtl/acq/chp_acq_fft_multiply.sv
rtl/acq/chp_acq_fft_twiddle.sv
rtl/acq/chp_acq_fft_rotate.sv
rtl/acq/chp_acq_fft_stage.sv
rtl/acq/chp_acq_fft.sv
rtl/acq/chp_acq_pkg.sv
rtl/acq/chp_acq_multiply.sv
rtl/acq/chp_acq_divide.sv
rtl/acq/chp_acq_peaks.sv
rtl/acq/chp_acq_source.sv
rtl/acq/chp_acq_sink.sv
rtl/acq/chp_acq_spectrum.sv
rtl/acq/chp_acq_schedule.sv
rtl/acq/chp_acq_report.sv
rtl/acq/chp_acq_control.sv
rtl/acq/chp_acq_csr.sv
rtl/acq/chp_acq.sv
