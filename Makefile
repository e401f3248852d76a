SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

TOP ?= rfdr_top
FILELIST ?= rtl/rfdr.f
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1800
CLOCK_PERIOD_PS = $(shell awk '$$2 == "clk_period" { print $$3 * 1000 }' syn/rfdr.sdc)

SRAM_MACROS := RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist
SG13G2 = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_LIB = $(SG13G2)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SRAM_LIBS = $(foreach macro,$(SRAM_MACROS),$(SG13G2)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
RTL_SOURCES = $(shell grep -v -e '^[-+]' -e '^ *$$' $(FILELIST) 2>/dev/null)

YOSYS_ENV = RFDR_TOP=$(TOP) RFDR_FILELIST=$(FILELIST) RFDR_SRAM_LIBS="$(SRAM_LIBS)" \
	RFDR_STDCELL_LIB=$(STDCELL_LIB) RFDR_PERIOD_PS=$(CLOCK_PERIOD_PS) \
	RFDR_SDC=syn/rfdr.sdc

# fail early and by name on a missing tool, source or PDK file
need_tools = for tool in $(1); do \
	  command -v $$tool >/dev/null || { echo "$$tool not found on PATH"; exit 1; }; done
need_sources = test -f $(FILELIST) || { echo "file list $(FILELIST) not found"; exit 1; }; \
	missing=0; for source in $(RTL_SOURCES); do \
	  test -f $$source || { echo "missing $$source, listed in $(FILELIST)"; missing=1; }; done; \
	test $$missing -eq 0 || { echo "$@ cannot run while sources are missing"; exit 1; }
need_pdk = test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }; \
	for lib in $(STDCELL_LIB) $(SRAM_LIBS); do \
	  test -f $$lib || { echo "PDK file $$lib not found"; exit 1; }; done

.PHONY: all lint elab test coverage formal synth pnr gate model mutants format clean

all: lint elab test

lint:
	@$(call need_tools,verilator slang verible-verilog-format)
	@$(need_sources)
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(FILELIST) rtl/lint.vlt \
	  2>&1 | tee $(BUILD)/lint/verilator.log
	slang --top $(TOP) -Wextra -Werror -f $(FILELIST) 2>&1 | tee $(BUILD)/lint/slang.log
	verible-verilog-format --verify --inplace $(RTL_SOURCES) 2>&1 | tee $(BUILD)/lint/format.log
	@echo "lint passed"

elab:
	@$(call need_tools,yosys)
	@$(need_sources)
	@$(need_pdk)
	mkdir -p $(BUILD)/elab
	$(YOSYS_ENV) RFDR_BUILD=$(BUILD)/elab yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab passed: no latch, combinational loop, undriven or multiply driven net"

# one run of the suite gives the verdicts and the coverage data; coverage and mutants reuse it
test:
	@$(call need_tools,verilator python3)
	python3 dv/run_tests.py --build $(BUILD)/test --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT)

coverage:
	@$(call need_tools,verilator verilator_coverage python3)
	@$(need_sources)
	python3 dv/coverage.py --build $(BUILD)/test --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT)

# Every task of every proof runs, default or not, and the proofs run side by side. Each task
# must end in PASS; a failed, undecided, timed-out or missing result fails the run.
FORMAL_JOBS = $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_TIMEOUT ?= 3600

formal:
	@$(call need_tools,sby yosys yices-smt2 bitwuzla timeout)
	@test -n "$(FORMAL_JOBS)" || { echo "no proofs found in dv/formal"; exit 1; }
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	@failed=0; for job in $(FORMAL_JOBS); do \
	  tasks=$$(cd dv/formal && sby --dumptasks $$job.sby) || \
	    { echo "FAIL $$job: sby cannot read its task list"; failed=1; continue; }; \
	  echo "$$tasks" > $(BUILD)/formal/$$job.tasks; \
	  mkdir -p $(BUILD)/formal/$$job; \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -j $(JOBS) \
	    --prefix $(abspath $(BUILD))/formal/$$job/$$job $$job.sby $$tasks) \
	    > $(BUILD)/formal/$$job.log 2>&1 & \
	done; \
	start=$$(date +%s); wait; echo "proofs took $$(( $$(date +%s) - start )) s"; \
	for job in $(FORMAL_JOBS); do \
	  test -f $(BUILD)/formal/$$job.tasks || continue; \
	  tasks=$$(cat $(BUILD)/formal/$$job.tasks); \
	  for task in $${tasks:-.}; do \
	    dir=$(BUILD)/formal/$$job/$$job; \
	    test "$$task" = . || dir=$${dir}_$$task; \
	    status=$$(cat $$dir/status 2>/dev/null || echo MISSING); \
	    case "$$status" in \
	      PASS*) echo "PASS $$(basename $$dir) ($$status)";; \
	      *) echo "FAIL $$(basename $$dir) ($$status, see $$dir/logfile.txt)"; failed=1;; \
	    esac; \
	  done; \
	done; \
	test $$failed -eq 0
	@echo "formal passed"

TECH_LEFS = $(SG13G2)/sg13g2_stdcell/lef/sg13g2_tech.lef $(SG13G2)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
	$(foreach macro,$(SRAM_MACROS),$(SG13G2)/sg13g2_sram/lef/$(macro).lef)

PLATFORM_HOME = $(FLOW_HOME)/platforms/ihp-sg13g2
PLACE_ENV = RFDR_TRACKS=$(PLATFORM_HOME)/make_tracks.tcl RFDR_WIRE_RC=$(PLATFORM_HOME)/setRC.tcl \
	RFDR_UTILIZATION=40 RFDR_DENSITY=0.6 RFDR_THREADS=$(PLACE_THREADS)
PLACE_THREADS ?= 4

# each timing step writes its reports before failing on negative slack, so the path summaries
# run either way and the steps' exit status is kept for the end
synth:
	@$(call need_tools,yosys openroad python3)
	@$(need_sources)
	@$(need_pdk)
	@for lef in $(TECH_LEFS); do test -f $$lef || { echo "PDK file $$lef not found"; exit 1; }; done
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set, the placed timing needs its platform"; exit 1; }
	@for tcl in make_tracks.tcl setRC.tcl; do \
	  test -f $(PLATFORM_HOME)/$$tcl || { echo "$(PLATFORM_HOME)/$$tcl not found"; exit 1; }; done
	rm -rf $(BUILD)/synth
	mkdir -p $(BUILD)/synth/placed
	TMPDIR=/tmp $(YOSYS_ENV) RFDR_BUILD=$(BUILD)/synth \
	  yosys -q -l $(BUILD)/synth/yosys.log -c syn/synth.tcl
	awk '$$1 ~ /^RM_IHPSG13_/ { print $$1, $$2 }' $(BUILD)/synth/netlist.v \
	  > $(BUILD)/synth/macros.txt
	python3 syn/cells_by_unit.py --area $(BUILD)/synth/area_by_unit.txt \
	  --units $(BUILD)/synth/units.txt --top $(TOP) --output $(BUILD)/synth/cells_by_unit.txt
	status=0; $(YOSYS_ENV) RFDR_LEFS="$(TECH_LEFS)" RFDR_BUILD=$(BUILD)/synth \
	  RFDR_NETLIST=$(BUILD)/synth/netlist.v \
	  openroad -no_splash -exit syn/timing.tcl > $(BUILD)/synth/timing.log 2>&1 || status=$$?; \
	python3 syn/paths_by_unit.py --units $(BUILD)/synth/units.txt \
	  --endpoints $(BUILD)/synth/endpoints.tsv --output $(BUILD)/synth/paths_by_unit.txt; \
	python3 syn/rules_by_unit.py --units $(BUILD)/synth/units.txt --rules $(BUILD)/synth/design_rules.tsv \
	  --summary $(BUILD)/synth/timing_summary.txt --output $(BUILD)/synth/rules_by_unit.txt; \
	placed_status=0; $(YOSYS_ENV) $(PLACE_ENV) RFDR_LEFS="$(TECH_LEFS)" RFDR_PLACE=1 \
	  RFDR_BUILD=$(BUILD)/synth/placed RFDR_NETLIST=$(BUILD)/synth/netlist.v \
	  openroad -no_splash -exit syn/timing.tcl > $(BUILD)/synth/placed/timing.log 2>&1 \
	  || placed_status=$$?; \
	python3 syn/paths_by_unit.py --units $(BUILD)/synth/units.txt \
	  --endpoints $(BUILD)/synth/placed/endpoints.tsv --output $(BUILD)/synth/placed/paths_by_unit.txt \
	  --stage "after global placement and repair_design, estimated wires"; \
	python3 syn/rules_by_unit.py --units $(BUILD)/synth/units.txt \
	  --rules $(BUILD)/synth/placed/design_rules.tsv --summary $(BUILD)/synth/placed/timing_summary.txt \
	  --output $(BUILD)/synth/placed/rules_by_unit.txt \
	  --stage "after global placement and repair_design, estimated wires"; \
	cat $(BUILD)/synth/cells_by_unit.txt $(BUILD)/synth/timing_summary.txt; \
	echo; cat $(BUILD)/synth/placed/timing_summary.txt; \
	echo "macros: $$(wc -l < $(BUILD)/synth/macros.txt), reports in $(BUILD)/synth and $(BUILD)/synth/placed"; \
	test $$status -eq 0 || { tail -n 3 $(BUILD)/synth/timing.log; exit $$status; }; \
	test $$placed_status -eq 0 || { tail -n 3 $(BUILD)/synth/placed/timing.log; exit $$placed_status; }

# layout unit by unit in the OpenROAD flow, each unit at its full size, and the scanner, which is
# over 40,000 cells, by its four parts; the units run one after the other and every unit is
# checked, so one failure does not hide the others
PNR_UNITS ?= rfdr_fetch_dma rfdr_sequencer rfdr_barrier_tracker rfdr_regs rfdr_rings \
	rfdr_framer rfdr_staging rfdr_stripe_writer rfdr_lane_engine rfdr_space_mgr rfdr_replay_dma \
	rfdr_scan_ctrl rfdr_scan_destripe rfdr_scan_parse rfdr_scan_report
PNR_CORES ?= 4

pnr:
	@$(call need_tools,yosys openroad klayout python3)
	@$(need_sources)
	@$(need_pdk)
	@test -f "$(FLOW_HOME)/Makefile" || { echo "the OpenROAD flow is not found, set FLOW_HOME"; exit 1; }
	rm -rf $(BUILD)/pnr
	mkdir -p $(BUILD)/pnr
	@failed=0; for unit in $(PNR_UNITS); do \
	  work=$(abspath $(BUILD))/pnr/$$unit; mkdir -p $$work; \
	  echo "layout of $$unit, log in $$work/flow.log"; \
	  MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	    RFDR_UNIT=$$unit WORK_HOME=$$work NUM_CORES=$(PNR_CORES) > $$work/flow.log 2>&1 \
	    || { echo "FAIL $$unit: the flow stopped, see $$work/flow.log"; \
	         echo "FAIL $$unit: the flow stopped" >> $(BUILD)/pnr/summary.txt; failed=1; continue; }; \
	  python3 syn/pnr/check_pnr.py --work $$work --unit $$unit --summary $(BUILD)/pnr/summary.txt \
	    || failed=1; \
	done; test $$failed -eq 0
	@echo "pnr passed: $(PNR_UNITS)"

# gate level, on the netlist of make synth
SRAM_MODELS = $(foreach model,RM_IHPSG13_1P_core_behavioral_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
	RM_IHPSG13_2P_core_behavioral_bm_bist_ideal RM_IHPSG13_2P_256x32_c2_bm_bist,\
	$(SG13G2)/sg13g2_sram/verilog/$(model).v)
GATE_NETLIST = $(BUILD)/synth/netlist_ports.v
# an append with a durable barrier, a power cut with its scan, a program fail and its retry
GATE_TESTS ?= top_smoke_one_append top_power_cut_basic top_program_fail_l1

gate:
	@$(call need_tools,yosys verilator iverilog vvp)
	@$(need_pdk)
	@test -f $(GATE_NETLIST) || { echo "$(GATE_NETLIST) not found, run make synth first"; exit 1; }
	rm -rf $(BUILD)/gate
	mkdir -p $(BUILD)/gate
	$(YOSYS_ENV) RFDR_BUILD=$(BUILD)/gate RFDR_NETLIST=$(GATE_NETLIST) \
	  yosys -q -l $(BUILD)/gate/cells.log -c dv/gate/rfdr_gate_cells.tcl
	RFDR_BUILD=$(BUILD)/gate RFDR_NETLIST=$(GATE_NETLIST) yosys -q -l $(BUILD)/gate/harness.log -c dv/gate/rfdr_gate_harness.tcl
	iverilog -g2012 -gno-specify -DFUNCTIONAL -s tb_rfdr_gate_reset -o $(BUILD)/gate/reset.vvp \
	  dv/gate/tb_rfdr_gate_reset.v $(BUILD)/gate/rfdr_gate_harness.v $(GATE_NETLIST) \
	  $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_udp.v \
	  $(SRAM_MODELS)
	vvp -n $(BUILD)/gate/reset.vvp > $(BUILD)/gate/reset.log 2>&1
	grep -qx "TEST PASSED" $(BUILD)/gate/reset.log || { tail -n 5 $(BUILD)/gate/reset.log; exit 1; }
	RFDR_GATE_CELLS=$(abspath $(BUILD))/gate/rfdr_top_cells.v verilator --binary --assert \
	  --x-assign unique --x-initial unique -j 2 --top-module rfdr_tb_top -Mdir $(BUILD)/gate/obj \
	  -o rfdr_tb_top -f dv/gate/rfdr_gate_top.f rtl/lint.vlt > $(BUILD)/gate/build.log 2>&1 \
	  || { tail -n 20 $(BUILD)/gate/build.log; exit 1; }
	@for test in $(GATE_TESTS); do \
	  ( set -- $$(awk -v name=$$test '$$1 == name && $$2 == "dv/tb/rfdr_tb_top.f"' dv/tests.list); \
	    test $$# -ge 3 || { echo "FAIL $$test: no top-level entry in dv/tests.list" \
	      > $(BUILD)/gate/$$test.verdict; exit 1; }; \
	    shift 2; seed=$${@: -1}; log=$(BUILD)/gate/$$test.log; start=$$(date +%s); \
	    $(BUILD)/gate/obj/rfdr_tb_top +verilator+rand+reset+2 +verilator+seed+$$seed $${@:1:$$#-1} \
	      > $$log 2>&1 && ! grep -qE "%Error|%Fatal|Assertion failed|TEST FAILED" $$log && \
	      grep -qx "TEST PASSED" $$log && verdict=PASS || verdict=FAIL; \
	    echo "$$verdict $$test, seed $$seed, $$(( $$(date +%s) - start )) s" \
	      > $(BUILD)/gate/$$test.verdict ) & \
	done; wait
	@failed=0; for test in $(GATE_TESTS); do \
	  cat $(BUILD)/gate/$$test.verdict 2>/dev/null || { echo "FAIL $$test: no verdict"; failed=1; }; \
	  grep -q ^PASS $(BUILD)/gate/$$test.verdict 2>/dev/null || failed=1; \
	done; test $$failed -eq 0
	@echo "gate passed: reset from unknown values and $(GATE_TESTS) on the synthesized netlist"

model:
	@test -f dv/model/Makefile || { echo "dv/model/Makefile not found, no model to run"; exit 1; }
	$(MAKE) -C dv/model

mutants:
	@$(call need_tools,verilator python3 eqy sby yosys bitwuzla yices-smt2)
	python3 dv/mutants.py run --build $(BUILD)/mutants --results $(BUILD)/test \
	  --cache $(BUILD)/ccache --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

format:
	@$(call need_tools,verible-verilog-format)
	verible-verilog-format --inplace $(RTL_SOURCES)

clean:
	rm -rf $(BUILD)
