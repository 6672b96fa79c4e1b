`verilator_config
// Shared packages define constants for every unit and both builds, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
// The write port of a two-port macro never reads, so its data output stays open
lint_off -rule PINCONNECTEMPTY -file "*rtl/common/chp_ram_2p_macro.sv"
// The SRAM macro models keep the BIST pins of the real macros, which are tied off
lint_off -rule UNUSEDSIGNAL -file "*dv/models/RM_IHPSG13_*"
// Same package waiver as above for file lists given with relative paths
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"
// The RAM checkers' reset flag is driven and read in different files, or only by a testbench
lint_off -rule UNDRIVEN -file "*rtl/common/chp_ram_check_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/chp_ram_check_pkg.sv"
// The register window names its cause pulse interrupt, which is only a C++ word
lint_off -rule SYMRSVDWORD -file "*rtl/if/chp_csr_if.sv" -match "*interrupt*"
// A unit linted alone leaves the far end of its interface ports open
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// The register file ignores AXI4-Lite protection and byte-offset bits, and only even channels request a slave abort
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs.sv" -match "*s_axil_*prot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs.sv" -match "*issue_address*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_channels.sv" -match "*slave_abort_request*"
// Odd channels are never masters, so their pair state and PAIR bits are unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_channels.sv" -match "*'pair_changing'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_channels.sv" -match "*'shadow_pair'*"
// An abort never starts a task, so the started flag of its report is not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_channels.sv" -match "*'abort_done'*"
// The decoder reads whole words and only the command fields of a write
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_decode.sv" -match "*'address'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/chp_regs_decode.sv" -match "*'write_data'*"
// The loop engine package holds constants for the programs and both store layouts, not all used by every module
lint_off -rule UNUSEDPARAM -file "*rtl/loop/chp_loop_pkg.sv"
// The loop operands take the whole packet and the slot words and read the fields of the job's steps
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/chp_loop_operands.sv" -match "*'packet'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/chp_loop_operands.sv" -match "*'cfg_read_data'*"
// The record builder takes whole latches, and their active flag is checked before a latch is taken
lint_off -rule UNUSEDSIGNAL -file "*rtl/timebase/chp_timebase_records.sv" -match "*'latch'*"
// The IDU's event queue reports a full queue through push_ready, so its fill level is left unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/idu/chp_idu_outputs.sv" -match "*event_count*"
// The IDU's symbol queue also reports a full queue through push_ready
lint_off -rule PINCONNECTEMPTY -file "*rtl/idu/chp_idu_outputs.sv" -match "*'count'*"
// The IDU's grid decisions take the whole dump, slot and integration state and read their own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/idu/chp_idu_grid.sv" -match "*'dump'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/idu/chp_idu_grid.sv" -match "*'slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/idu/chp_idu_grid.sv" -match "*'state'*"
// The symbol position j stays below 10, so the NH10 chip select reads only its low four bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/idu/chp_idu.sv" -match "*'j_q'*"
// The correlator keeps the CodeLength parameter name that the core passes, over the package constant
lint_off -rule VARHIDDEN -file "*rtl/corr/chp_corr.sv" -match "*CodeLength*"
lint_off -rule VARHIDDEN -file "*rtl/top/chp_core.sv" -match "*CodeLength*"
// The loop queue holds at most one place per channel in its order FIFO, which has a place for every channel, so only the queue checker reads the count
lint_off -rule UNUSEDSIGNAL -file "*rtl/loop/chp_loop_queue.sv" -match "*order_count*"
// The register file's AXI queues leave their fill counts open
lint_off -rule PINCONNECTEMPTY -file "*rtl/regs/chp_regs_axi.sv" -match "*'count'*"
// Both builds read the FFT package, and only the FFT's own modules use its twiddle constants
lint_off -rule UNUSEDPARAM -file "*rtl/acq/chp_acq_fft_pkg.sv"
// The sequencer's parts take the whole settings and channel state, and each reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/chp_seq_*.sv" -match "*'settings'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/chp_seq_output.sv" -match "*'current'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/chp_seq_output.sv" -match "*'next'*"
// The decisions take whole handoff results and read only their tag and fault flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/chp_seq_decide.sv" -match "*'handoff_held'*"
// The engine registers a decision without its start state, which it takes from the handoff port
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/chp_seq_engine.sv" -match "*'decision_state'*"
// The acquisition engine keeps the CodeLength parameter name that the core passes
lint_off -rule VARHIDDEN -file "*rtl/acq/chp_acq*.sv" -match "*CodeLength*"
// Every stage of the engine takes the whole settings word and pass descriptor and reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/chp_acq_s*.sv" -match "*'settings'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/chp_acq_source.sv" -match "*'current'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/chp_acq_sink.sv" -match "*'head'*"
// The result registers keep the whole job result, whose channel fields go only to the sequencer
lint_off -rule UNUSEDSIGNAL -file "*rtl/acq/chp_acq_csr.sv" -match "*'held'*"
// The export queue cannot overfill, because reads are issued only with room for their words
lint_off -rule UNUSEDSIGNAL -file "*rtl/snapshot/chp_snapshot.sv" -match "*fifo_push_ready*"
// The spectrum write queue is drained by bank, so its fill count is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/acq/chp_acq_spectrum.sv" -match "*'count'*"
