SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILDS := small large
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-mutants elab test test-release test-unit test-top mutants format coverage coverage-report

all: lint elab test

lint: lint-verilator lint-slang lint-mutants

# every mutant row must still name its line, so an edit above a row fails here and not at the end of CI
lint-mutants:
	$(PYTHON) dv/mutants/run.py --check

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator lint: $$b"; \
	  verilator --lint-only -Wall --top-module cpd_top rtl/cpd_lint.vlt -f rtl/cpd_$$b.f; \
	  echo "verilator lint: $$b with the test harness"; \
	  verilator --lint-only -Wall --timing --timescale 1ns/1ps --top-module cpd_tb_top rtl/cpd_lint.vlt \
	    dv/tb/cpd_tb_top.vlt -f rtl/cpd_$$b.f dv/tb/cpd_tb_top.sv; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  echo "slang: $$b"; \
	  slang --quiet --top cpd_top -f rtl/cpd_$$b.f; \
	  echo "slang: $$b with the test harness"; \
	  slang --quiet --timescale 1ns/1ps --top cpd_tb_top -f rtl/cpd_$$b.f dv/tb/cpd_tb_top.sv; \
	done

elab:
	@set -e; mkdir -p build/elab; for b in $(BUILDS); do \
	  echo "yosys elab: $$b"; \
	  yosys -q -l build/elab/$$b.log -c syn/elab.tcl -- $$b || { tail -30 build/elab/$$b.log; exit 1; }; \
	done

# cases marked release take about an hour of CPU together, so CI leaves them to make test-release
test:
	$(PYTHON) -m pytest -n $(JOBS) -q -rxXfE -m "not release" dv

test-release:
	$(PYTHON) -m pytest -n $(JOBS) -q -rxXfE -m release dv

test-unit:
	$(PYTHON) -m pytest -n $(JOBS) -q -rxXfE dv/unit

test-top:
	$(PYTHON) -m pytest -n $(JOBS) -q -rxXfE -m "not release" dv/tests

# pytest exit 1 only means failed tests, which make test reports; their partial runs still count here
coverage:
	@find build/coverage -name 'coverage_*.dat' -delete 2> /dev/null || true
	@CPD_COVERAGE=1 $(PYTHON) -m pytest -n $(JOBS) -q -rxXfE dv; status=$$?; \
	  if [ $$status -gt 1 ]; then echo "coverage: the test run did not complete (pytest exit $$status)"; exit 1; fi; \
	  if [ $$status -eq 1 ]; then echo "coverage: some tests failed, see above"; fi
	$(PYTHON) dv/coverage/report.py

# report on the data of a test run made with CPD_COVERAGE=1
coverage-report:
	$(PYTHON) dv/coverage/report.py

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(MUTANT_ARGS)

# Each task of every .sby file runs alone, FORMAL_JOBS at a time, in a folder of its own, because tasks of one
# file that share a prefix also share sby's status database and can meet on it. sby exits non-zero on a failed, undecided
# or timed-out task, and any such task fails the target.
FORMAL_JOBS ?= $(JOBS)
FORMAL_SBY := $(sort $(wildcard syn/formal/*.sby))
# a file without a [tasks] section runs as one job named all
FORMAL_TASKS := $(foreach f,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(f))).,\
  $(or $(shell sed -n '/^\[tasks\]/,/^\[/{/^[A-Za-z]/{s/[ :].*//;p}}' $(f)),all)))

.PHONY: formal
formal:
	@mkdir -p build/formal
	@echo "formal: prove tasks are unbounded proofs, bmc and cover tasks are bounded by the depth in each .sby"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_TASKS))

formal-%:
	@mkdir -p build/formal
	@job=$*; name=$${job%.*}; task=$${job##*.}; log=build/formal/$${name}_$$task.log; start=$$(date +%s); \
	if (cd syn/formal && sby -f --prefix ../../build/formal/$$task/$$name $$name.sby $${task/#all/}) > $$log 2>&1; \
	then result=passed; else result=FAILED; fi; \
	printf '%s\nformal: %s %s %s in %d s\n' \
	  "$$(grep -E 'summary: engine_[0-9]+ \(.*\) returned|summary: +(failed|reached)|DONE' $$log | sed 's/^SBY [0-9:]* //')" \
	  $$name $$task $$result $$(( $$(date +%s) - start )); \
	test $$result = passed

# gate-level checks of the netlist that make synth leaves, run outside CI after it
GATES_BUILD ?= small
GATES_NETLIST ?= build/orfs/results/asap7/cpd_top_$(GATES_BUILD)/base/1_2_yosys.v
GATES_CASE ?= add_path
GATES_WINDOW ?= 1200
GATES_DIR := build/gates
GATES_N := $(if $(filter large,$(GATES_BUILD)),16,1)
GATES_E1_W := $(if $(filter large,$(GATES_BUILD)),10,6)
GATES_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATES_TILES := $(wildcard rtl/common/cpd_tile_*_model.sv rtl/common/fake*.sv)

# routed netlists of laid-out units in place of their RTL, the rest of cpd_top staying RTL
GATES_UNITS ?=
GATES_UNIT_NETLISTS ?= $(foreach unit,$(GATES_UNITS),build/orfs/results/asap7/$(unit)_$(GATES_BUILD)/base/6_final.v)

.PHONY: gates
ifneq ($(strip $(GATES_UNIT_NETLISTS)),)
gates:
	@for f in $(GATES_UNIT_NETLISTS); do test -f $$f || { echo "gates: no netlist at $$f, run make pnr"; exit 1; }; done
	@mkdir -p $(GATES_DIR)
	CPD_GATES_UNITS="$(abspath $(GATES_UNIT_NETLISTS))" CPD_BUILD=$(GATES_DIR) $(PYTHON) dv/gates/top_gates.py \
	  $(GATES_CASE) $(GATES_N)
else
gates:
	@test -f $(GATES_NETLIST) || { echo "gates: no netlist at $(GATES_NETLIST), run make synth SYN_BUILD=$(GATES_BUILD)"; exit 1; }
	@mkdir -p $(GATES_DIR)
	iverilog -g2012 -o $(GATES_DIR)/xcheck.vvp -s cpd_gates_xcheck -Pcpd_gates_xcheck.E1_W=$(GATES_E1_W) \
	  dv/gates/cpd_gates_xcheck.sv $(GATES_TILES) $(GATES_NETLIST) $(GATES_CELLS) 2> $(GATES_DIR)/iverilog.log
	vvp -n $(GATES_DIR)/xcheck.vvp +window=$(GATES_WINDOW) > $(GATES_DIR)/xcheck.log; grep '^xcheck' $(GATES_DIR)/xcheck.log
	grep -q '^XCHECK PASS' $(GATES_DIR)/xcheck.log
	CPD_GATES=$(abspath $(GATES_NETLIST)) CPD_BUILD=$(GATES_DIR) $(PYTHON) dv/gates/top_gates.py $(GATES_CASE) $(GATES_N)
endif

format:
	verible-verilog-format --inplace $$(find rtl dv -name '*.sv')

# ASAP7 implementation with the OpenROAD flow, outside CI
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= large
PNR_BUILD ?= small
PNR_UNIT ?= cpd_hopp
# units above 40,000 cells at the small build keep only arrays up to this size in flops
PNR_TILE_UNITS := cpd_host cpd_mapper cpd_lo_rx cpd_desync
PNR_TILE_BITS ?= $(if $(filter $(PNR_UNIT),$(PNR_TILE_UNITS)),1024)
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/build/orfs NUM_CORES=$(JOBS)

# generic cell count of one unit, RAM tiles as one cell each, for growth checks between commits
CELLS_BUILD ?= large
CELLS_UNIT ?= cpd_top
.PHONY: cells
cells:
	@mkdir -p build/cells
	yosys -q -l build/cells/$(CELLS_UNIT)_$(CELLS_BUILD).log -c syn/cells.tcl -- $(CELLS_BUILD) $(CELLS_UNIT)
	@grep -E '^ +[0-9]+ +(cells|.\$$_.*DFF.*|.\$$mem_v2)$$' build/cells/$(CELLS_UNIT)_$(CELLS_BUILD).txt

.PHONY: synth pnr
synth:
	$(ORFS) CPD_BUILD=$(SYN_BUILD) synth
	$(ORFS) CPD_BUILD=$(SYN_BUILD) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=cpd_sta
	$(PYTHON) syn/report.py synth build/orfs/reports/asap7/cpd_top_$(SYN_BUILD)/base

# the small build is far past 40,000 cells, so layout is run on one unit at a time
pnr:
	$(ORFS) CPD_BUILD=$(PNR_BUILD) CPD_UNIT=$(PNR_UNIT) PNR_TILE_BITS=$(PNR_TILE_BITS)
	CPD_STAGE=final $(ORFS) CPD_BUILD=$(PNR_BUILD) CPD_UNIT=$(PNR_UNIT) PNR_TILE_BITS=$(PNR_TILE_BITS) \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=cpd_sta
	$(PYTHON) syn/report.py pnr build/orfs/reports/asap7/$(PNR_UNIT)_$(PNR_BUILD)/base
