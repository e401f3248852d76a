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

.PHONY: all lint elab test coverage formal synth model mutants format clean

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

# Every task of every proof runs, default or not, and must end in PASS. A failed, undecided,
# timed-out or missing result fails the run.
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
	  mkdir -p $(BUILD)/formal/$$job; \
	  start=$$(date +%s); \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -j $(JOBS) \
	    --prefix $(abspath $(BUILD))/formal/$$job/$$job $$job.sby $$tasks) \
	    > $(BUILD)/formal/$$job.log 2>&1 || true; \
	  echo "$$job: $$(( $$(date +%s) - start )) s"; \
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

# the timing step writes its reports before failing on negative slack, so the path summary runs
# either way and the step's exit status is kept for the end
synth:
	@$(call need_tools,yosys openroad python3)
	@$(need_sources)
	@$(need_pdk)
	@for lef in $(TECH_LEFS); do test -f $$lef || { echo "PDK file $$lef not found"; exit 1; }; done
	rm -rf $(BUILD)/synth
	mkdir -p $(BUILD)/synth
	TMPDIR=/tmp $(YOSYS_ENV) RFDR_BUILD=$(BUILD)/synth \
	  yosys -q -l $(BUILD)/synth/yosys.log -c syn/synth.tcl
	awk '$$1 ~ /^RM_IHPSG13_/ { print $$1, $$2 }' $(BUILD)/synth/netlist.v \
	  > $(BUILD)/synth/macros.txt
	python3 syn/cells_by_unit.py --area $(BUILD)/synth/area_by_unit.txt \
	  --units $(BUILD)/synth/units.txt --top $(TOP) --output $(BUILD)/synth/cells_by_unit.txt
	status=0; $(YOSYS_ENV) RFDR_LEFS="$(TECH_LEFS)" RFDR_BUILD=$(BUILD)/synth \
	  openroad -no_splash -exit syn/timing.tcl > $(BUILD)/synth/timing.log 2>&1 || status=$$?; \
	python3 syn/paths_by_unit.py --units $(BUILD)/synth/units.txt \
	  --endpoints $(BUILD)/synth/endpoints.tsv --output $(BUILD)/synth/paths_by_unit.txt; \
	cat $(BUILD)/synth/cells_by_unit.txt $(BUILD)/synth/timing_summary.txt; \
	echo "macros: $$(wc -l < $(BUILD)/synth/macros.txt), reports in $(BUILD)/synth"; \
	test $$status -eq 0 || { tail -n 3 $(BUILD)/synth/timing.log; exit $$status; }

model:
	@test -f dv/model/Makefile || { echo "dv/model/Makefile not found, no model to run"; exit 1; }
	$(MAKE) -C dv/model

mutants:
	@$(call need_tools,verilator python3 eqy)
	python3 dv/mutants.py run --build $(BUILD)/mutants --results $(BUILD)/test \
	  --cache $(BUILD)/ccache --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

format:
	@$(call need_tools,verible-verilog-format)
	verible-verilog-format --inplace $(RTL_SOURCES)

clean:
	rm -rf $(BUILD)
