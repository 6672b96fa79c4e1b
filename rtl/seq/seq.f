rtl/seq/chp_seq_pkg.sv
rtl/seq/chp_seq_csr.sv
rtl/seq/chp_seq_watch.sv
rtl/seq/chp_seq_decide.sv
rtl/seq/chp_seq_engine.sv
rtl/seq/chp_seq_output.sv
rtl/seq/chp_seq_records.sv
rtl/seq/chp_seq.sv
