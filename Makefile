# Chepstow-GNSS L5 baseband

BUILDS := chp_l5_top chp_l5_dual_top
TESTS ?=

.PHONY: all lint elab test regress coverage jitter mutants formal clean fft_area acq_search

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

# Every test of make test and the regression tests of dv/*/regress.txt, outside CI and without coverage
regress:
	python3 scripts/check_regs_header.py
	python3 scripts/run_tests.py --regress $(TESTS)

# Merge the coverage files of the last make test, failing below 90 % or on a cover point never hit
coverage:
	python3 scripts/coverage.py

# Loop engine acceptance: realized bandwidth and phase jitter at 36 and 31 dB-Hz
jitter:
	python3 scripts/run_tests.py --regress --exact loop_jitter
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

# Standard cells of the FFT alone at full size and flattened, outside CI. FFT_AREA_MAP=flow maps
# with the flow's adders and ABC script instead of Yosys's defaults.
FFT_AREA_MAP ?= generic

fft_area:
	@mkdir -p build/fft_area
	FFT_AREA_MAP=$(FFT_AREA_MAP) nice -n 10 yosys -q -l build/fft_area/yosys_$(FFT_AREA_MAP).log \
	  -c scripts/fft_area.tcl
	@grep -E "^ +[0-9]+ .*cells$$" build/fft_area/cells_$(FFT_AREA_MAP).txt | head -1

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

# Full-size synthesis through the OpenROAD flow, outside CI, of the single build unless
# SYNTH_TOP=chp_l5_dual_top
SYNTH_TOP ?= chp_l5_top
SYN_CORES ?= 4
SYN_FLOW = nice -n 10 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/syn NUM_CORES=$(SYN_CORES)

SYNTH_LOG = build/syn/logs/ihp-sg13g2/$(SYNTH_TOP)_s12/base/synth_report.log

# The flow pipes the report through tee, so read its log for the two bounded synchronizer inputs
.PHONY: synth
synth:
	$(SYN_FLOW) DESIGN_NAME=$(SYNTH_TOP) NUM_SLICES=12 UNIT= clean_synth
	rm -f $(SYNTH_LOG)
	$(SYN_FLOW) DESIGN_NAME=$(SYNTH_TOP) NUM_SLICES=12 UNIT= synth
	$(SYN_FLOW) DESIGN_NAME=$(SYNTH_TOP) NUM_SLICES=12 UNIT= run RUN_SCRIPT=$(CURDIR)/syn/synth_report.tcl RUN_LOG_NAME_STEM=synth_report
	@test "$$(grep -c '^synth report: bound from ' $(SYNTH_LOG))" -eq 2 || \
	  { echo "synth: $(SYNTH_LOG) does not report the bounds of rst_n and time_mark"; exit 1; }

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
	@grep "^synth unit module: " $(UNIT_LOG) || { echo "synth_unit: no split by module in $(UNIT_LOG)"; exit 1; }
	@grep "^synth unit: " $(UNIT_LOG) || { echo "synth_unit: no result line in $(UNIT_LOG)"; exit 1; }

# Layout of every unit of chp_core as its own top, outside CI. Units near or under 60,000 cells
# at full size are laid out at full size, the others at the reduced size given here.
# The IDU keeps about 105,000 cells at any channel count, so each of its submodules is laid out
# as its own top at full size. The state RAM and the shared multiplier are each one of several
# bodies of their module, so they are named with their instance.
PNR_IDU_UNITS = chp_ram_1p.state_ram chp_idu_grid chp_idu_records chp_idu_config chp_idu_abort \
                chp_idu_wipe chp_idu_registers chp_idu_nh20 chp_idu_outputs \
                chp_idu_multiply.shared_multiply chp_idu_sums chp_idu_discriminate
PNR_UNITS = chp_timebase chp_fe chp_snapshot chp_seq chp_regs chp_dma chp_fec chp_loop \
            chp_corr $(PNR_IDU_UNITS) chp_acq
PNR_SIZE = NUM_SLICES=12
PNR_SIZE_chp_corr = NUM_SLICES=1
PNR_SIZE_chp_idu = NUM_SLICES=1
PNR_SIZE_chp_acq = DESIGN_NAME=chp_core NUM_SLICES=1 FFT_LOG2=12 CODE_LENGTH=2046
PNR_DESIGN = chp_l5_top_s12
PNR_DESIGN_chp_corr = chp_l5_top_s1
PNR_DESIGN_chp_idu = chp_l5_top_s1
PNR_DESIGN_chp_acq = chp_core_s1_f12
PNR_CORES ?= 2
PNR_FLOW = nice -n 10 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           WORK_HOME=$(CURDIR)/build/syn NUM_CORES=$(PNR_CORES) DESIGN_NAME=chp_l5_top \
           $(or $(PNR_SIZE_$(UNIT)),$(PNR_SIZE)) UNIT=$(UNIT) FLOW_VARIANT=pnr_$(UNIT)

.PHONY: pnr pnr_unit
pnr_unit:
	@test -n "$(UNIT)" || { echo "pnr_unit: name a unit module, for example UNIT=chp_fe"; exit 1; }
	$(PNR_FLOW)

# Run every unit, then check them all, so that one failed run does not hide the others
pnr:
	@mkdir -p build/syn
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) --no-print-directory pnr_unit UNIT=$$unit || echo "pnr: the flow stopped on $$unit"; \
	done
	python3 syn/layout_report.py build/syn \
	  $(foreach unit,$(PNR_UNITS),$(unit)=$(or $(PNR_DESIGN_$(unit)),$(PNR_DESIGN)))

# Synthesized netlist of the one-slice top in simulation, outside CI: reset from unknown values in
# Icarus with the PDK's cell models, then top_regs_reset in Verilator on the flattened netlist
NETLIST_RUN = build/syn/results/ihp-sg13g2/chp_l5_top_s1/netlist
NETLIST_DIR = build/netlist
STDCELL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib

.PHONY: netlist
netlist:
	nice -n 10 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/syn NUM_CORES=2 DESIGN_NAME=chp_l5_top NUM_SLICES=1 UNIT= \
	  FLOW_VARIANT=netlist synth
	@mkdir -p $(NETLIST_DIR)
	@echo "netlist: reset from unknown values in Icarus"
	rm -f $(NETLIST_DIR)/tb_netlist_reset.vvp
	iverilog -g2012 -gno-specify -s tb_netlist_reset -o $(NETLIST_DIR)/tb_netlist_reset.vvp \
	  $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v \
	  $$(cat dv/models/models.f) dv/netlist/tb_netlist_reset.sv $(NETLIST_RUN)/1_2_yosys.v \
	  2>&1 | grep -v "sorry: ifnone with an edge-sensitive path" > $(NETLIST_DIR)/iverilog.log; \
	  test -f $(NETLIST_DIR)/tb_netlist_reset.vvp || { cat $(NETLIST_DIR)/iverilog.log; exit 1; }
	vvp -n $(NETLIST_DIR)/tb_netlist_reset.vvp | tee $(NETLIST_DIR)/tb_netlist_reset.log
	@grep -q "TEST PASSED" $(NETLIST_DIR)/tb_netlist_reset.log
	@echo "netlist: top_regs_reset in Verilator"
	NETLIST=$(NETLIST_RUN)/1_2_yosys.v FLAT_NETLIST=$(NETLIST_DIR)/chp_l5_top_flat.v \
	  STDCELL_LIB=$(STDCELL_DIR)/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	  SRAM_LIBS="$(wildcard $(SRAM_LIB_DIR)/RM_IHPSG13_*_typ_1p20V_25C.lib)" \
	  nice -n 10 yosys -q -l $(NETLIST_DIR)/flatten.log -c syn/netlist_flatten.tcl
	nice -n 10 verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-TIMESCALEMOD --x-assign unique --x-initial unique -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  -f dv/netlist/tb_netlist_top.f $(NETLIST_DIR)/chp_l5_top_flat.v --top-module tb_netlist_top \
	  -Mdir $(NETLIST_DIR)/verilator -o tb_netlist_top > $(NETLIST_DIR)/verilator.log
	$(NETLIST_DIR)/verilator/tb_netlist_top +verilator+seed+11 +verilator+rand+reset+2 \
	  +test=regs_reset | tee $(NETLIST_DIR)/top_regs_reset.log
	@grep -q "TEST PASSED" $(NETLIST_DIR)/top_regs_reset.log
	@echo "netlist: both checks passed"
