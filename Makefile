# Fritillary-AER build and test targets

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc 2> /dev/null || echo 2)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR ?= /tmp

RTL_F      := rtl/fa_router.f
CHK_F      := rtl/fa_chk.f
MODELS     := $(wildcard dv/models/*.sv)
REF_SV     := dv/ref/fa_ref_pkg.sv
REF_C      := dv/ref/fa_ref.c
RESULTS    := $(BUILD)/results.txt

VCOMMON    := --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique
VFLAGS     := --binary -j $(JOBS) $(VCOMMON) -CFLAGS -O1

# Bench builds. In the flat benches, which the mutation rows use, DFG is off
# because it renumbers the generated temporaries in the class header after a
# one-line change, which makes a mutant rebuild recompile the whole bench, and
# the code run once (constructors, initial settle) is compiled at -O0. Do not
# add -fno-localize, which steadies the header further, because the router
# bench fails router.vc2_mark_handback with it. The hierarchical benches keep
# the full optimization, because the management bench built with both flags
# failed mgmt.remote_rw and mgmt.vc2_one_credit. The compiler cache lets the
# benches share the runtime objects and the mutant rows the files that their
# fault left unchanged.
HIER_BENCHES := torus mgmt
VBENCH     = $(if $(filter $(1),$(HIER_BENCHES)),$(VCOMMON),$(VCOMMON) -fno-dfg)
CBENCH     = OPT_FAST=-O1 OPT_SLOW=$(if $(filter $(1),$(HIER_BENCHES)),-O1,-O0) OPT_GLOBAL=-O1
export OBJCACHE := $(if $(shell command -v ccache 2> /dev/null),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros

# The single-router and unit testbenches carry line, branch and cover point
# coverage, so one run of the test list gives both the test results and the
# coverage. The multi-router benches are built without it, because a
# --hierarchical build with coverage crashes in Verilator 5.052 when it writes
# its coverage data at the end of a run.
COVERAGE   ?= 1
VEXTRA     ?=
COV_BENCHES := router mc_alloc route_unit
COV_FLAGS  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)

# Testbenches: name, top module, sources
TB_router     := dv/tb/router/tb_router.sv
TB_torus      := dv/tb/torus/tb_torus.sv
TB_mc_alloc   := dv/tb/unit/tb_mc_alloc.sv
TB_route_unit := dv/tb/unit/tb_route_unit.sv
TB_mgmt       := dv/tb/mgmt/tb_mgmt.sv

# The multi-router benches verilate the router once and share it between
# tiles
EXTRA_torus   := --hierarchical dv/tb/torus/fa_tb_torus.vlt
EXTRA_mgmt    := --hierarchical dv/tb/mgmt/fa_tb_mgmt.vlt
COMMON_TB     := $(sort $(wildcard dv/tb/common/*pkg.sv)) $(filter-out %pkg.sv,$(sort $(wildcard dv/tb/common/*.sv)))

.PHONY: all ci lint elab test coverage formal model synth clean results-reset summary benches

all: ci

# Everything CI runs, with one closing line
ci: results-reset
	-@$(MAKE) --no-print-directory lint
	-@$(MAKE) --no-print-directory elab
	-@$(MAKE) --no-print-directory coverage
	-@$(MAKE) --no-print-directory formal
	-@$(MAKE) --no-print-directory mutants
	@dv/summary.sh $(RESULTS)

results-reset:
	@mkdir -p $(BUILD)
	@rm -f $(RESULTS)

# Lint: Verilator -Wall and slang on the shipped build, with its checkers
lint:
	@mkdir -p $(BUILD)/lint
	@if $(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(CHK_F) syn/fakeram7_2048x39.v syn/fakeregfile_64x64.v --top-module fa_router \
	      > $(BUILD)/lint/verilator.log 2>&1; then \
	   echo "PASS lint-verilator" | tee -a $(RESULTS); \
	 else cat $(BUILD)/lint/verilator.log; echo "FAIL lint-verilator" | tee -a $(RESULTS); fi
	@if $(SLANG) -f $(RTL_F) -f $(CHK_F) syn/fakeram7_2048x39.v syn/fakeregfile_64x64.v --top fa_router \
	      > $(BUILD)/lint/slang.log 2>&1 && ! grep -q "warning:" $(BUILD)/lint/slang.log; then \
	   echo "PASS lint-slang" | tee -a $(RESULTS); \
	 else cat $(BUILD)/lint/slang.log; echo "FAIL lint-slang" | tee -a $(RESULTS); fi

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@if $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null 2>&1; then \
	   echo "PASS elab" | tee -a $(RESULTS); \
	 else tail -30 $(BUILD)/elab/yosys.log; echo "FAIL elab" | tee -a $(RESULTS); fi

# Testbench binaries, verilated first and then compiled by the generated
# makefile under this make's job slots, so that benches built side by side
# share JOBS. Every C++ file is kept apart (no output groups), so that a
# mutant rebuild compiles only the files its fault changes.
define BENCH_RULE
$(BUILD)/$(1)/obj/Vtb_$(1).mk: $$(TB_$(1)) $$(COMMON_TB) $$(MODELS) $$(REF_SV) $$(REF_C) $$(shell sed -n 's/^\(rtl\/.*\)/\1/p' $(RTL_F) $(CHK_F)) $$(wildcard dv/tb/$(2)/*.sv) $$(wildcard dv/tb/$(2)/*.svh)
	@mkdir -p $(BUILD)/$(1)
	@start=$$$$SECONDS; $(VERILATOR) --cc --exe --main --output-groups 0 $(call VBENCH,$(1)) $(VEXTRA) $(if $(filter $(1),$(COV_BENCHES)),$(COV_FLAGS)) -Idv/tb/$(2) -Idv/tb/common -f $(RTL_F) -f $(CHK_F) $(MODELS) $(REF_SV) $$(COMMON_TB) \
	  $$(filter-out $$(TB_$(1)),$$(wildcard dv/tb/$(2)/*.sv)) $$(TB_$(1)) $(abspath $(REF_C)) \
	  $$(EXTRA_$(1)) --top-module tb_$(1) --Mdir $(BUILD)/$(1)/obj -o ../tb > $(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }; \
	  echo "verilate $$$$((SECONDS - start)) s" > $(BUILD)/$(1)/build.time

$(BUILD)/$(1)/tb: $(BUILD)/$(1)/obj/Vtb_$(1).mk
	@start=$$$$SECONDS; $(MAKE) --no-print-directory -C $(BUILD)/$(1)/obj -f Vtb_$(1)$(if $(findstring --hierarchical,$(EXTRA_$(1))),_hier).mk $(call CBENCH,$(1)) \
	  >> $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }; \
	  echo "compile $$$$((SECONDS - start)) s" >> $(BUILD)/$(1)/build.time
endef

$(eval $(call BENCH_RULE,router,router))
$(eval $(call BENCH_RULE,torus,torus))
$(eval $(call BENCH_RULE,mc_alloc,unit))
$(eval $(call BENCH_RULE,route_unit,unit))
$(eval $(call BENCH_RULE,mgmt,mgmt))

# Reference model self-test
$(BUILD)/ref/selftest: dv/ref/fa_ref.c dv/ref/fa_ref.h dv/ref/fa_ref_selftest.c
	@mkdir -p $(BUILD)/ref
	@gcc -O2 -Wall -Wextra -o $@ dv/ref/fa_ref_selftest.c dv/ref/fa_ref.c

# Benches named in the test list are built side by side first
BENCHES := $(sort $(filter-out ref,$(shell grep -v '^\#' dv/tests.list | cut -d' ' -f1)))
# The slowest builds start first
SLOW_BENCHES := torus mgmt router
BENCHES := $(filter $(SLOW_BENCHES),$(BENCHES)) $(filter-out $(SLOW_BENCHES),$(BENCHES))
test:
	@mkdir -p $(BUILD)/logs
	@rm -rf $(BUILD)/coverage/tests && mkdir -p $(BUILD)/coverage/tests
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(BENCHES:%=$(BUILD)/%/tb) $(BUILD)/ref/selftest \
	  > $(BUILD)/logs/prebuild.log 2>&1
	@dv/run_tests.sh dv/tests.list $(BUILD) $(RESULTS) $(JOBS)

# Tests too slow for every landing, on the same benches (outside CI)
.PHONY: test-long
test-long:
	@mkdir -p $(BUILD)/logs $(BUILD)/coverage/tests
	@rm -f $(BUILD)/results-long.txt
	@dv/run_tests.sh dv/tests-long.list $(BUILD) $(BUILD)/results-long.txt $(JOBS)

# Coverage of the test list run above, against the targets and the cover points
COVER_BENCHES := router
coverage: test
	@dv/coverage/report.sh $(BUILD)/coverage $(RESULTS) "$(COVER_BENCHES)"

# Proofs on the reduced three-port router, one line per property, and the
# reachability covers of its harness
FORMAL_TASKS := loss credit flush progress-in progress-out cover
formal:
	@formal/run.sh $(BUILD)/formal $(RESULTS) $(FORMAL_TASKS)

# Murphi models of the flush protocol and of VC2 flow control (outside CI)
model:
	@command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }
	@model/run_models.sh $(BUILD)/model

# Cycle model of the two-stage allocator under the saturation load (outside CI)
ALLOC_WINDOW ?= 2500
ALLOC_FLAGS  ?=
.PHONY: alloc-model
alloc-model:
	@mkdir -p $(BUILD)/alloc_model
	@gcc -std=c99 -O2 -Wall -Wextra -o $(BUILD)/alloc_model/fa_alloc_model dv/ref/fa_alloc_model.c
	@set -o pipefail; $(BUILD)/alloc_model/fa_alloc_model $(ALLOC_FLAGS) -w $(ALLOC_WINDOW) 1 2 3 | tee $(BUILD)/alloc_model/results.txt

# Synthesis with the stock flow and post-synthesis timing at the slow corner (outside CI)
ASAP7_LIB   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_RESULTS = $(abspath $(BUILD)/syn)/results/asap7/fa_router/base
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/syn
	$(MAKE) -C $(BUILD)/syn -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/syn) NUM_CORES=$(JOBS) synth
	FA_SYN_RESULTS=$(SYN_RESULTS) FA_SDC=$(abspath syn/constraint.sdc) \
	  FA_WC_LIBS="$$(ls $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
	    $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ASAP7_LIB)/fakeram7_2048x39.lib $(ASAP7_LIB)/fakeregfile_64x64.lib)" \
	  sta -no_init -exit syn/timing.tcl 2>&1 | grep -v "Warning 1212" | tee $(BUILD)/syn/timing.rpt
	@grep -A3 "Chip area for module" $(BUILD)/syn/reports/asap7/fa_router/base/synth_stat.txt | head -3
	@grep -E "^ +[0-9]+ +[0-9.E+]+ cells" $(BUILD)/syn/reports/asap7/fa_router/base/synth_stat.txt | head -1

# Synthesis with the slice hierarchy kept, and its slow-corner timing with the
# critical path of each pipeline cycle (outside CI)
SLICE_RESULTS = $(abspath $(BUILD)/syn-slices)/results/asap7/fa_router/base
.PHONY: synth-slices
synth-slices:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/syn-slices
	$(MAKE) -C $(BUILD)/syn-slices -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config_slices.mk) \
	  WORK_HOME=$(abspath $(BUILD)/syn-slices) NUM_CORES=$(JOBS) synth
	FA_NETLIST=$(SLICE_RESULTS)/1_2_yosys.v FA_SDC=$(abspath syn/constraint.sdc) \
	  FA_WC_LIBS="$$(ls $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
	    $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ASAP7_LIB)/fakeram7_2048x39.lib $(ASAP7_LIB)/fakeregfile_64x64.lib)" \
	  sta -no_init -exit syn/slices.tcl 2>&1 | grep -v "Warning 1212" | tee $(BUILD)/syn-slices/timing.rpt

# Layout block by block at full size with the stock flow (outside CI)
PNR_BLOCKS ?= fa_flush_unit fa_mgmt fa_input_slice fa_input_slice_local fa_output_slice \
              fa_local_slice
PNR_CORES  ?= 2
.PHONY: pnr pnr-check pnr-budgets
# Each block starts from an empty folder, so that the check reads only reports
# of this run, and a failed flow fails the target after the check has run.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@status=0; \
	 for block in $(or $(BLOCK),$(PNR_BLOCKS)); do \
	   rm -rf $(BUILD)/pnr/$$block; \
	   mkdir -p $(BUILD)/pnr/$$block; \
	   echo "layout $$block"; \
	   $(MAKE) -C $(BUILD)/pnr/$$block -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	     WORK_HOME=$(abspath $(BUILD)/pnr/$$block) BLOCK=$$block NUM_CORES=$(PNR_CORES) \
	     > $(BUILD)/pnr/$$block/flow.log 2>&1 \
	     || { echo "FAIL flow $$block, see $(BUILD)/pnr/$$block/flow.log"; status=1; }; \
	 done; \
	 $(MAKE) --no-print-directory pnr-check || status=1; \
	 exit $$status

pnr-check:
	@syn/pnr/check_pnr.sh $(BUILD)/pnr $(or $(BLOCK),$(PNR_BLOCKS))

# Boundary times of every block port, from the make synth-slices netlist
SLICE_NETLIST ?= $(SLICE_RESULTS)/1_2_yosys.v
pnr-budgets:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(SLICE_NETLIST) || { echo "FAIL pnr-budgets: no netlist $(SLICE_NETLIST), run make synth-slices"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	@set -o pipefail; FA_NETLIST=$(SLICE_NETLIST) FA_SDC=$(abspath syn/constraint.sdc) \
	  FA_WC_LIBS="$$(ls $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
	    $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(ASAP7_LIB)/fakeram7_2048x39.lib $(ASAP7_LIB)/fakeregfile_64x64.lib)" \
	  sta -no_init -exit syn/pnr/budgets.tcl 2>&1 | grep -v "Warning 1212" | tee $(BUILD)/pnr/budgets.rpt

# Netlist checks on the make synth netlist (outside CI): one router test with the
# cell models, and the control outputs from X in Icarus
GATE_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
ASAP7_CELLS   = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TEST    ?= unicast_multicast
.PHONY: gatesim gatesim-router gatesim-reset gate-netlist
gatesim:
	@$(MAKE) --no-print-directory -k gatesim-router gatesim-reset

gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "FAIL gatesim: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/gate

gatesim-router: gate-netlist
	@$(VERILATOR) $(VFLAGS) -Wno-SPECIFYIGN -Idv/tb/router -Idv/tb/common $(ASAP7_CELLS) $(GATE_NETLIST) \
	  $(MODELS) $(REF_SV) $(COMMON_TB) $(TB_router) $(abspath $(REF_C)) --top-module tb_router \
	  --Mdir $(BUILD)/gate/obj -o ../tb_router > $(BUILD)/gate/build_router.log 2>&1 \
	  || { tail -40 $(BUILD)/gate/build_router.log; echo "FAIL gatesim-router: build"; exit 1; }
	@$(BUILD)/gate/tb_router +test=$(GATE_TEST) +seed=1 > $(BUILD)/gate/router.log 2>&1; \
	 if grep -q "^TEST PASSED: $(GATE_TEST)" $(BUILD)/gate/router.log && ! grep -q "^TEST FAILED" $(BUILD)/gate/router.log; \
	 then echo "PASS gatesim-router.$(GATE_TEST)"; else tail -20 $(BUILD)/gate/router.log; echo "FAIL gatesim-router.$(GATE_TEST)"; exit 1; fi

gatesim-reset: gate-netlist
	@iverilog -g2012 -o $(BUILD)/gate/tb_gate_reset $(ASAP7_CELLS) $(GATE_NETLIST) \
	  dv/models/fakeram7_2048x39.sv dv/models/fakeregfile_64x64.sv dv/tb/gate/tb_gate_reset.sv > $(BUILD)/gate/build_reset.log 2>&1 \
	  || { tail -40 $(BUILD)/gate/build_reset.log; echo "FAIL gatesim-reset: build"; exit 1; }
	@vvp -n $(BUILD)/gate/tb_gate_reset > $(BUILD)/gate/reset.log 2>&1; \
	 if grep -q "^TEST PASSED: gate_reset" $(BUILD)/gate/reset.log && ! grep -q "^TEST FAILED" $(BUILD)/gate/reset.log; \
	 then echo "PASS gatesim-reset"; else tail -25 $(BUILD)/gate/reset.log; echo "FAIL gatesim-reset"; exit 1; fi

# Mutation table rows, each applied to its own copy of the tree and built from
# the real tree's bench objects, one row per job
MUTANT_JOBS ?= $(JOBS)
.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)
	@dv/mutants/run.sh -b $(BUILD) -j $(MUTANT_JOBS) -r $(RESULTS)

clean:
	rm -rf $(BUILD)
