SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
PDK_ROOT ?= /opt/pdk
SRAM_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
STDCELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
RTL_FILES := $(filter %.sv,$(shell cat rtl/tev.f))
# Until the top level exists every module in the design file list is a top.
TOP ?= $(if $(filter rtl/tev_top.sv,$(RTL_FILES)),tev_top,$(shell sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(RTL_FILES)))

comma := ,
space := $(subst ,, )

export BUILD_DIR := $(BUILD)

.PHONY: help lint test coverage elab model formal mutants mutants-ci synth sta budget gls pnr pnr-top clean

help:
	@echo "make lint        Verilator -Wall and slang on rtl/tev.f (TOP=$(TOP)), Verible format check"
	@echo "make test        all tests (dv/run.sh; dv/run.sh -k REGEX runs a subset)"
	@echo "make coverage    all tests with line, branch and cover-point coverage in $(BUILD)/coverage"
	@echo "make elab        Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make model       Murphi models in model/ with rumur"
	@echo "make formal      SymbiYosys proofs in formal/ at small sizes"
	@echo "make mutants     every row of mut/mutants.tsv, each on a copy against the tests of its unit"
	@echo "make mutants-ci  every fourth row of mut/mutants.tsv, the share that CI runs, without the eqy proofs and without running waived rows"
	@echo "mut/draw.sh -a TOTAL | -n COUNT -t TESTS FILE...    appends mutants to the table"
	@echo "mut/run.sh [-f TABLE] [-j JOBS] [-e EVERY] [-p] [ID...]  runs mutants on copies"
	@echo "make synth       ORFS synthesis of TOP with syn/config.mk, in $(BUILD)/syn"
	@echo "make sta         OpenROAD timing at the slow and fast corners on the netlist of make synth"
	@echo "make budget      port delays of every unit of make pnr from the make synth netlist, into syn/port_budget.txt;"
	@echo "                 fails on a path through more than one unit between launch and capture"
	@echo "make gls         gate-level reset test (Icarus), cell test (both) and two top-level tests (Verilator) on the make synth netlist"
	@echo "make pnr         ORFS layout of every unit (UNIT="name ..." picks one or more) with syn/pnr.mk, in $(BUILD)/pnr/UNIT"
	@echo "make pnr-top     timing of tev_top at both corners from models of the units in PNR_TOP_DIR (default $(BUILD)/pnr), in $(BUILD)/pnr-top"
	@echo "make clean       remove $(BUILD)/"

# LINT
lint:
	@for top in $(TOP); do \
	  echo "verilator lint $$top"; \
	  verilator --lint-only --quiet -Wall lint/verilator.vlt -f rtl/tev.f --top-module $$top; \
	done
	@echo "slang $(TOP)"
	@slang -q -Werror -f lint/slang.args -f rtl/tev.f --top $(subst $(space),$(comma),$(strip $(TOP)))
	@echo "verible format check"
	@status=0; \
	for file in $$(find rtl dv -name '*.sv' | sort); do \
	  verible-verilog-format --verify "$$file" || { echo "not formatted: $$file"; status=1; }; \
	done; \
	exit $$status

# TESTS
test:
	dv/run.sh

# COVERAGE
coverage:
	dv/coverage.sh

# ELABORATION
# The SRAM macros and the standard cells are read from the PDK as blackboxes, so the
# latch of the clock gate cell is not counted. The Slang frontend drives undriven nets
# from x through a buffer, so such buffers are reported.
elab:
	@test -d "$(SRAM_VERILOG)" || { echo "elab: no SRAM models in $(SRAM_VERILOG)"; exit 1; }
	@test -f "$(STDCELL_LIB)" || { echo "elab: no standard cell library $(STDCELL_LIB)"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@for top in $(TOP); do \
	  echo "yosys elab $$top"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$top.log -p " \
	    read_verilog -lib -D FUNCTIONAL $(SRAM_VERILOG)/RM_IHPSG13_[12]P_[0-9]*_bm_bist.v; \
	    read_liberty -lib $(STDCELL_LIB); \
	    read_slang -D SYNTHESIS --ignore-assertions --ignore-timing -f rtl/tev.f --top $$top; \
	    hierarchy -check -top $$top; \
	    proc; \
	    flatten; \
	    select -assert-none t:\$$dlatch* t:\$$adlatch* t:\$$dlatchsr* t:\$$sr; \
	    check -assert; \
	    tee -q -o $(BUILD)/elab/$$top.buffers dump t:\$$buf; \
	  " >/dev/null; \
	  if grep -A2 "connect .A .*[0-9]'x" $(BUILD)/elab/$$top.buffers | grep "connect .Y"; then \
	    echo "elab: $$top has undriven nets (driven by x above)"; \
	    exit 1; \
	  fi; \
	done

# MURPHI MODELS
MODEL_THREADS ?= 2
model:
	@mkdir -p $(BUILD)/model
	@command -v rumur >/dev/null || { echo "model: rumur is not installed (Debian package rumur)"; exit 1; }
	@models=$$(ls model/*.m 2>/dev/null) || { echo "model: no model/*.m"; exit 1; }; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "rumur $$model"; \
	  rumur --scalarset-schedules off --threads $(MODEL_THREADS) \
	    --output $(BUILD)/model/$$name.c $$model || exit 1; \
	  cc -std=gnu11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$name || { echo "model: $$name failed or ran past five minutes"; exit 1; }; \
	done

# FORMAL
# Every task must pass; sby exits non-zero on a failed, unknown or timed-out task.
FORMAL_RUNS := page_alloc:prove,cover ctrl:order,reserve,cover busy:prove,cover retire:prove,cover
formal:
	@mkdir -p $(BUILD)/formal
	@for run in $(FORMAL_RUNS); do \
	  proof=$${run%%:*}; tasks=$${run#*:}; \
	  echo "sby $$proof $$tasks"; \
	  TMPDIR=/tmp sby -f formal/$$proof.sby --prefix $(BUILD)/formal/$$proof $${tasks//,/ } || exit 1; \
	done

# MUTANTS
mutants:
	mut/run.sh

mutants-ci:
	mut/run.sh -e 4 -p

# SYNTHESIS
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; }
	@test $(words $(TOP)) -eq 1 || { echo "synth: give one TOP"; exit 1; }
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/syn DESIGN_NAME=$(TOP) synth
	syn/area.sh $(abspath $(BUILD))/syn/reports/ihp-sg13g2/tev/base/synth_stat.txt

# Pre-placement timing of the netlist that make synth left in $(BUILD)/syn.
SYNTH_NETLIST ?= $(abspath $(BUILD))/syn/results/ihp-sg13g2/tev/base/1_2_yosys.v
sta:
	@test -s "$(SYNTH_NETLIST)" || { echo "sta: no netlist, run make synth first"; exit 1; }
	DESIGN_NAME=$(TOP) syn/sta.sh $(SYNTH_NETLIST) $(abspath $(BUILD))/sta

# Port budget of the units that make pnr lays out, from the timing of the netlist of
# make synth. The table is committed, so make pnr runs without it. BUDGET_DIR holds
# the log and the rows. It fails, and leaves the table as it is, when a path crosses
# more than one unit between the unit that launches it and the unit that captures it
# and is not a listed handshake (syn/budget.tcl, PATH RULE).
BUDGET_DIR ?= $(abspath $(BUILD))/budget
budget:
	@test -s "$(SYNTH_NETLIST)" || { echo "budget: no netlist, run make synth first"; exit 1; }
	BUDGET_UNITS="$(PNR_UNITS)" syn/budget.sh $(SYNTH_NETLIST) $(abspath $(BUDGET_DIR))

# GATE-LEVEL SIMULATION
# The reset test runs in Icarus Verilog, the top-level tests in Verilator, and the cell
# test in both.
gls:
	@test -s "$(SYNTH_NETLIST)" || { echo "gls: no netlist, run make synth first"; exit 1; }
	dv/gls/run.sh $(SYNTH_NETLIST) $(abspath $(BUILD))/gls

# LAYOUT
# Every unit of tev_top that holds logic is laid out alone with its own macros, in
# $(BUILD)/pnr/UNIT. UNIT picks one or more; without it the units run one after
# another. The flow stops at the final report, without metal fill or a merged GDS.
PNR_UNITS := tev_link_rx tev_pattern_lane tev_mem_arb tev_page_alloc tev_desc_store \
  tev_builder tev_rdo tev_ctrl tev_regs tev_trig_log tev_recovery
UNIT ?= $(PNR_UNITS)
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; }
	@for unit in $(UNIT); do \
	  [[ " $(PNR_UNITS) " == *" $$unit "* ]] || { echo "pnr: $$unit is not one of: $(PNR_UNITS)"; exit 1; }; \
	done
	@status=0; \
	for unit in $(UNIT); do \
	  work=$(abspath $(BUILD))/pnr/$$unit; \
	  flow="$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk WORK_HOME=$$work DESIGN_NAME=$$unit"; \
	  echo "pnr: $$unit in $$work"; \
	  { TMPDIR=/tmp $$flow route && TMPDIR=/tmp $$flow $$work/logs/ihp-sg13g2/tev/base/6_report.log \
	    $$work/results/ihp-sg13g2/tev/base/6_final.sdc; } || \
	    { echo "pnr: the flow stopped on $$unit"; status=1; }; \
	done; \
	syn/pnr_report.sh $(addprefix $(abspath $(BUILD))/pnr/,$(UNIT)) || status=1; \
	exit $$status

# ASSEMBLED TIMING
# Timing of tev_top from a model of every routed unit of make pnr in PNR_TOP_DIR and
# the glue logic of the make synth netlist, in PNR_TOP_OUT. PNR_TOP_SYNTH_UNITS=1
# times the units without a layout from their synthesized netlists, for debugging,
# and fails all the same.
PNR_TOP_DIR ?= $(abspath $(BUILD))/pnr
PNR_TOP_OUT ?= $(abspath $(BUILD))/pnr-top
pnr-top:
	@test -s "$(SYNTH_NETLIST)" || { echo "pnr-top: no netlist, run make synth first"; exit 1; }
	TOP_UNITS="$(PNR_UNITS)" syn/top_timing.sh $(SYNTH_NETLIST) $(abspath $(PNR_TOP_DIR)) $(abspath $(PNR_TOP_OUT))

clean:
	rm -rf $(BUILD)
