# Chepstow-GNSS L5 baseband

BUILDS := chp_l5_top chp_l5_dual_top
TESTS ?=

.PHONY: all lint elab test coverage jitter mutants formal clean fft_area acq_search

all: lint elab test

# The SRAM macros have no model in the PDK that may ship, so lint reads the testbench's own models
LINT_FILES = -f rtl/$$top.f -f rtl/chp_checkers.f -f dv/models/models.f

lint:
	@for top in $(BUILDS); do \
	  echo "lint: verilator -Wall $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt $(LINT_FILES) --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  slang -q $(LINT_FILES) --top $$top || exit 1; \
	done
	@echo "lint: clean"

elab:
	@mkdir -p build/elab
	@for top in $(BUILDS); do \
	  echo "elab: yosys $$top"; \
	  TOP=$$top yosys -q -l build/elab/$$top.log -c syn/elab.tcl || exit 1; \
	done
	@echo "elab: clean"

test:
	python3 scripts/check_regs_header.py
	python3 scripts/run_tests.py --coverage $(TESTS)

# Merge the coverage files of the last make test, failing below 90 % or on a cover point never hit
coverage:
	python3 scripts/coverage.py

# Loop engine acceptance: realized bandwidth and phase jitter at 36 and 31 dB-Hz
jitter:
	python3 scripts/run_tests.py loop_jitter
	@grep -h "^FIGURE" build/sim/tb_loop/loop_jitter.log

mutants:
	bash scripts/mutants.sh run

# Prove the correlator invariants and the snapshot ownership, failing on any fail, time-out or unknown result
formal:
	@mkdir -p build/formal
	cd formal && sby -f -j 3 --prefix ../build/formal/corr corr.sby
	cd formal && sby -f --prefix ../build/formal/snapshot snapshot.sby
	@for task in corr_channel_once corr_one_generation corr_dump_spacing corr_dump_order snapshot_owner; do \
	  grep -qx "PASS.*" build/formal/$$task/status || { echo "formal: $$task did not pass"; exit 1; }; \
	  echo "formal: $$task $$(cat build/formal/$$task/status)"; \
	done

# Standard cells of the FFT alone at full size, outside CI
fft_area:
	@mkdir -p build/fft_area
	nice -n 10 yosys -q -l build/fft_area/yosys.log -c scripts/fft_area.tcl
	@grep -E "^ +[0-9]+ .*cells$$" build/fft_area/cells.txt | head -1
# Full search of one PRN on the acquisition testbench, outside CI: engine cycles against 493 and 600 ms
ACQ_SEARCH_DIR = build/acq_search

acq_search:
	@mkdir -p $(ACQ_SEARCH_DIR)
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --x-assign unique --x-initial unique -O3 -CFLAGS -O2 -f dv/acq/tb_acq_full.f \
	  --top-module tb_acq_full -Mdir $(ACQ_SEARCH_DIR) -o tb_acq_full > $(ACQ_SEARCH_DIR)/build.log
	$(ACQ_SEARCH_DIR)/tb_acq_full +verilator+seed+11 +verilator+rand+reset+2 +test=full_search \
	  +watchdog_cycles=60000000 | tee $(ACQ_SEARCH_DIR)/acq_search.log
	@grep -q "TEST PASSED" $(ACQ_SEARCH_DIR)/acq_search.log
	@grep -h "^FIGURE" $(ACQ_SEARCH_DIR)/acq_search.log

clean:
	rm -rf build

# Full-size synthesis through the OpenROAD flow, outside CI
SYN_FLOW = nice -n 10 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/syn NUM_CORES=4

.PHONY: synth
synth:
	$(SYN_FLOW) DESIGN_NAME=chp_l5_top NUM_SLICES=12 UNIT= clean_synth
	$(SYN_FLOW) DESIGN_NAME=chp_l5_top NUM_SLICES=12 UNIT= synth
	$(SYN_FLOW) DESIGN_NAME=chp_l5_top NUM_SLICES=12 UNIT= run RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=synth_report

# One unit at full size through the same synthesis, outside CI, for example UNIT=chp_idu
UNIT ?=
UNIT_FLOW = $(SYN_FLOW) DESIGN_NAME=chp_l5_top NUM_SLICES=12 UNIT=$(UNIT) FLOW_VARIANT=unit_$(UNIT)
UNIT_LOG = build/syn/logs/ihp-sg13g2/chp_l5_top_s12/unit_$(UNIT)/synth_report.log

.PHONY: synth_unit
synth_unit:
	@test -n "$(UNIT)" || { echo "synth_unit: name a unit module, for example UNIT=chp_idu"; exit 1; }
	@for tool in yosys openroad; do \
	  command -v $$tool > /dev/null || { echo "synth_unit: $$tool is not installed"; exit 1; }; \
	done
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth_unit: FLOW_HOME holds no OpenROAD flow"; exit 1; }
	$(UNIT_FLOW) clean_synth
	rm -f $(UNIT_LOG)
	$(UNIT_FLOW) synth
	$(UNIT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=synth_report
	@grep "^synth unit: " $(UNIT_LOG) || { echo "synth_unit: no result line in $(UNIT_LOG)"; exit 1; }

# Layout at reduced size through the OpenROAD flow, outside CI
PNR_DIR = build/syn/logs/ihp-sg13g2/chp_l5_top_s1/base

.PHONY: pnr
pnr:
	$(SYN_FLOW) DESIGN_NAME=chp_l5_top NUM_SLICES=1
	python3 syn/layout_report.py $(PNR_DIR) $(subst /logs/,/reports/,$(PNR_DIR))
