# ============================================================================
# Makefile : Lint, tests, elaboration, synthesis and protocol models
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
NPROC       := $(shell nproc)

include tools/tools.mk

# ----------------------------------------------------------------------------
# Design and open tools
# ----------------------------------------------------------------------------
TOP           := tg_top
BUILDS        := default pnr lane1 lane2 ctx4 block4
ELAB_BUILDS   := default pnr
MACRO_LIST    := rtl/macros/macros.f
MACRO_MODELS  := $(sort $(wildcard rtl/macros/*.sv))
WAIVERS       := rtl/lint/waivers.vlt
VERILATOR     := verilator
SLANG         := slang
RUMUR         := rumur
CC            := cc
MODEL_SECONDS := 300
TEST_LISTS    :=

VERILATOR_LINT = $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS)
SLANG_LINT     = $(SLANG) -q -Werror

# ----------------------------------------------------------------------------
# One unit alone: make lint-unit UNIT=lane, make elab-unit UNIT=common
# ----------------------------------------------------------------------------
# A top may carry parameters, as tg_fifo:-GDEPTH=200:-GWIDTH=100.
UNIT             ?= common
UNIT_TOPS_common := tg_ram_1p tg_ram_1p:-GWORDS=40:-GWIDTH=500 \
                    tg_ram_1r1w tg_ram_1r1w:-GWORDS=32 \
                    tg_fifo tg_fifo:-GDEPTH=200:-GWIDTH=100 tg_skid
UNIT_CHK_common  := rtl/common/tg_handshake_chk.sv rtl/common/tg_fifo_chk.sv \
                    rtl/common/tg_ram_chk.sv
UNIT_TOPS        ?= $(or $(UNIT_TOPS_$(UNIT)),tg_$(UNIT))
UNIT_LISTS       := rtl/common/common.f $(if $(filter common,$(UNIT)),,rtl/$(UNIT)/$(UNIT).f)

# ----------------------------------------------------------------------------
# Synthesis: make synth, make synth SYNTH_TOPS="tg_out tg_disp"
# ----------------------------------------------------------------------------
SYNTH_LIST       := rtl/tg_default.f
SYNTH_SDC        := syn/tg_top.sdc
SYNTH_SCRIPT     := tools/synth_report.tcl
SYNTH_DIR        := build/syn
SYNTH_UNITS      := tg_regs tg_cmd tg_err tg_disp tg_out tg_cache tg_mem tg_lane
SYNTH_ALL        := $(SYNTH_UNITS) tg_top
SYNTH_TOPS       ?= tg_top $(SYNTH_UNITS)
ASAP7_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
                      AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                      OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                      SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(foreach m,$(MACRO_MODELS),$(ASAP7_LIB_DIR)/$(basename $(notdir $(m))).lib)
SYNTH_LIBS       := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
SYNTH_SECTIONS   := 1 2 3 4 5 6 7 8 9 10
# The platform bars these cells in layout, so synthesis bars them too
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

need = command -v $(1) >/dev/null || { echo "error: $(1) is not installed" >&2; exit 1; }
have = for f in $(1); do test -f $$f || { echo "error: missing $$f" >&2; exit 1; }; done

.PHONY: lint test test-verilator coverage elab synth formal model mutants mutants-ci mutants-equiv checker-bugs
.PHONY: clean lint-unit elab-unit test-bugs
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(ELAB_BUILDS))
.PHONY: $(addprefix synth-,$(SYNTH_ALL))

# ============================================================================
# Lint of every shipped build
# ============================================================================
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call need,$(VERILATOR)); $(call need,$(SLANG))
	@$(call have,rtl/tg_$*.f $(MACRO_LIST) $(WAIVERS))
	@echo "lint $*"
	$(VERILATOR_LINT) --top-module $(TOP) -F rtl/tg_$*.f -F $(MACRO_LIST)
	$(SLANG_LINT) --top $(TOP) -F rtl/tg_$*.f -F $(MACRO_LIST)

lint-unit:
	@$(call need,$(VERILATOR)); $(call need,$(SLANG))
	@$(call have,$(UNIT_LISTS) $(UNIT_CHK_$(UNIT)) $(MACRO_LIST) $(WAIVERS))
	@$(foreach t,$(UNIT_TOPS),echo "lint $(UNIT) $(subst :, ,$(t))"; \
	  $(VERILATOR_LINT) --top-module $(subst :, ,$(t)) $(addprefix -F ,$(UNIT_LISTS)) \
	    -F $(MACRO_LIST); \
	  $(SLANG_LINT) --top $(subst :, ,$(t)) $(addprefix -F ,$(UNIT_LISTS)) -F $(MACRO_LIST);)
	@$(foreach c,$(UNIT_CHK_$(UNIT)),echo "lint $(UNIT) $(basename $(notdir $(c)))"; \
	  $(VERILATOR_LINT) --top-module $(basename $(notdir $(c))) $(UNIT_CHK_$(UNIT)); \
	  $(SLANG_LINT) --top $(basename $(notdir $(c))) $(UNIT_CHK_$(UNIT));)

# ============================================================================
# Tests
# ============================================================================
# TEST_LISTS may name some tests.list files, else every dv/*/tests.list runs.
test:
	@$(call need,$(SIM))
	@SIM_TEST='$(SIM_TEST)' dv/run_tests.sh $(TEST_LISTS)

# The same lists in Verilator with assertions on. Tests of one build share a
# model under build/verilator, which the first of them compiles within its
# own time limit. The tests in dv/verilator.skip are left out, with reasons.
VERILATOR_TEST := $(CURDIR)/dv/scripts/verilator_test.sh "$$TOP" "$$SEED"

test-verilator:
	@$(call need,$(VERILATOR))
	@$(call have,dv/verilator.skip)
	@TEST_TIMEOUT=$${TEST_TIMEOUT:-3600} TEST_SKIP=dv/verilator.skip \
	  SIM_TEST='$(VERILATOR_TEST)' dv/run_tests.sh $(TEST_LISTS)

# ============================================================================
# Line, branch and cover point coverage in Verilator
# ============================================================================
# The tests of COVERAGE_SELECT run in Verilator, in that order and
# COVERAGE_JOBS at a time, each build's model shared by its tests. Their
# counts are merged into build/coverage/merged.dat with an annotated copy of
# the sources in build/coverage/annotated. Meanwhile the default build is
# converted to C++ alone, so that every point it holds can be looked up among
# the runs. The figures are written to build/coverage/summary.txt. Like the
# runs' models, the conversion leaves out the gate pass, which took most of
# its time.
COVERAGE_SELECT  := dv/coverage.list
COVERAGE_EXCLUDE := dv/coverage.exclude
COVERAGE_DIR     := build/coverage
COVERAGE_RUN     := coverage
COVERAGE_JOBS    ?= $(NPROC)
COVERAGE_FLOOR   := 90
COVERAGE_DEFAULT := $(VERILATOR) --cc --exe --main --timing --assert --coverage-line \
                    --coverage-user -fno-gate -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
                    --top-module tb -F rtl/tg_default.f -F dv/top/tb.f -F $(MACRO_LIST)

coverage:
	@$(call need,$(VERILATOR)); $(call need,verilator_coverage); $(call need,python3)
	@$(call have,$(COVERAGE_SELECT) $(COVERAGE_EXCLUDE) dv/verilator.skip)
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	$(COVERAGE_DEFAULT) --Mdir $(COVERAGE_DIR)/default >$(COVERAGE_DIR)/default.log 2>&1 & \
	default=$$!; \
	TEST_RUN=$(COVERAGE_RUN) TEST_JOBS=$(COVERAGE_JOBS) TEST_TIMEOUT=$${TEST_TIMEOUT:-1800} \
	  TEST_SKIP=dv/verilator.skip TEST_SELECT=$(COVERAGE_SELECT) \
	  SIM_TEST='$(VERILATOR_TEST)' dv/run_tests.sh | tee $(COVERAGE_DIR)/tests.log || \
	  { wait $$default; echo "error: a coverage run failed" >&2; exit 1; }; \
	wait $$default || { echo "error: the default build did not convert, see $(COVERAGE_DIR)/default.log" >&2; exit 1; }; \
	dats=(); \
	for name in $$(awk '!/^#/ && NF {print $$1}' $(COVERAGE_SELECT)); do \
	  dat=build/test/$$name/$(COVERAGE_RUN)/coverage.dat; \
	  test -s $$dat || { echo "error: missing $$dat" >&2; exit 1; }; \
	  dats+=($$dat); \
	done; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat "$${dats[@]}" >$(COVERAGE_DIR)/merge.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/merge.log; echo "error: merging the coverage data failed" >&2; exit 1; }; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	  >$(COVERAGE_DIR)/annotate.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/annotate.log; echo "error: annotating the sources failed" >&2; exit 1; }; \
	rc=0; dv/scripts/coverage.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_EXCLUDE) $(COVERAGE_FLOOR) \
	  $(COVERAGE_DIR)/default >$(COVERAGE_DIR)/summary.txt || rc=$$?; \
	grep -q '^coverage: lines' $(COVERAGE_DIR)/summary.txt || \
	  { echo "error: no figures in $(COVERAGE_DIR)/summary.txt" >&2; rc=1; }; \
	echo "wall time $$(( $$(date +%s) - start )) s" >>$(COVERAGE_DIR)/summary.txt; \
	grep -E '^(coverage|default build|cover points|error|wall)' $(COVERAGE_DIR)/summary.txt; \
	exit $$rc

# ============================================================================
# Elaboration by the synthesis tool's lint
# ============================================================================
elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	@$(call need,$(SYNTH))
	@$(call have,rtl/tg_$*.f $(MACRO_MODELS))
	@echo "elab $*"
	$(call ELAB_RUN,$(TOP),rtl/tg_$*.f,$(MACRO_MODELS))

elab-unit:
	@$(call need,$(SYNTH))
	@$(call have,$(UNIT_LISTS) $(MACRO_MODELS))
	@$(foreach t,$(UNIT_TOPS),echo "elab $(UNIT) $(subst :, ,$(t))"; \
	  $(call ELAB_RUN,$(subst :, ,$(t)),$(UNIT_LISTS),$(MACRO_MODELS));)

# ============================================================================
# Synthesis of the default build at the ASAP7 slow corner
# ============================================================================
# Every top in SYNTH_TOPS is built alone from the default build list and the
# one SDC into build/syn/TOP/, and build/syn/report.txt sums them up. The
# default is tg_top whole (about 12 minutes on 8 cores, with a peak of 22.6
# GB, so nothing else may run beside it), then each unit alone for its own
# figures. make synth SYNTH_TOPS=tg_out builds one unit.
$(addprefix synth-,$(SYNTH_ALL)): synth-%:
	@$(call need,$(SYNTH))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call have,$(SYNTH_LIST) $(SYNTH_SDC) $(SYNTH_LIBS) $(SYNTH_SCRIPT))
	@echo "synth $*"
	@rm -rf $(SYNTH_DIR)/$* && mkdir -p $(SYNTH_DIR)/$*
	@$(call SYNTH_RUN,$*,$(SYNTH_LIST),$(SYNTH_SDC),$(SYNTH_DIR)/$*/netlist.v,$(SYNTH_DIR)/$*/stages,$(SYNTH_LIBS),$(SYNTH_DONT_USE)) \
	  >$(SYNTH_DIR)/$*/synth.log 2>&1 || \
	  { tail -n 20 $(SYNTH_DIR)/$*/synth.log; echo "error: synthesis of $* failed" >&2; exit 1; }
	@$(call have,$(SYNTH_DIR)/$*/netlist.v)
	@$(call SYNTH_REPORT,$*,$(SYNTH_DIR)/$*/netlist.v,$(SYNTH_SDC),$(SYNTH_DIR)/$*/synth.log,$(SYNTH_LIBS)) \
	  >$(SYNTH_DIR)/$*/report.txt 2>$(SYNTH_DIR)/$*/report.log || \
	  { tail -n 20 $(SYNTH_DIR)/$*/report.log; echo "error: report of $* failed" >&2; exit 1; }
	@for s in $(SYNTH_SECTIONS); do \
	  grep -q "^$$s " $(SYNTH_DIR)/$*/report.txt || \
	    { echo "error: section $$s missing in $(SYNTH_DIR)/$*/report.txt" >&2; exit 1; }; \
	done
	@grep -q '^summary| ' $(SYNTH_DIR)/$*/report.txt || \
	  { echo "error: no summary line in $(SYNTH_DIR)/$*/report.txt" >&2; exit 1; }
	@sed -n '/^1 Summary/,/^Verdict/p' $(SYNTH_DIR)/$*/report.txt | tail -n +3

synth: $(addprefix synth-,$(SYNTH_TOPS))
	@{ echo "Synthesis of $(SYNTH_LIST) at $(SYNTH_SDC), one line per top."; \
	   echo "Slacks in ps: the layout estimate of synthesis, the netlist's own"; \
	   echo "path report, and the lower of the two, which gives the verdict."; \
	   echo; \
	   printf '%-10s %9s %9s %6s %9s %9s %9s %-7s %s\n' Top Cells Registers Macros \
	     Estimate Netlist Verdict Timing "Macros by type"; \
	   for t in $(SYNTH_TOPS); do \
	     grep -h '^summary| ' $(SYNTH_DIR)/$$t/report.txt; \
	   done | awk '{ low = ($$6 < $$7) ? $$6 : $$7; \
	     printf "%-10s %9d %9d %6d %9.1f %9.1f %9.1f %-7s %s\n", $$2, $$3, $$4, $$5, \
	       $$6, $$7, low, (low < 0) ? "missed" : "met", ($$8 == "") ? "none" : $$8 }'; \
	   echo; \
	   echo "Each top's paths are in $(SYNTH_DIR)/TOP/report.txt."; \
	 } | tee $(SYNTH_DIR)/report.txt

# ============================================================================
# Mutants: deliberate test bugs applied to copies of the tree
# ============================================================================
# MUTANTS may name some rows by ID, else every row runs. Each row runs its one
# test in its own copy, MUTANT_JOBS rows at a time, and no further row starts
# once a row is neither killed, waived nor proved equal. Each run stops at its
# 50th error, because a mutant that makes a checker fail in every cycle would
# otherwise run into the wall-clock limit. A wall-clock time-out is no kill
# and fails the target.
#
# The planted window faults of dv/mutants/window_bugs.tsv (W rows) are not
# drawn rows and run from their own table after the drawn ones. MUTANTS may
# name them as well.
MUTANT_JOBS ?= $(NPROC)
MUTANT_IDS   = $(if $(MUTANTS),$(filter M%,$(MUTANTS)),$(shell awk -F'\t' '/^M/ {print $$1}' dv/mutants/mutants.tsv))
WINDOW_BUG_IDS = $(if $(MUTANTS),$(filter W%,$(MUTANTS)),$(shell awk -F'\t' '/^W/ {print $$1}' dv/mutants/window_bugs.tsv))

# The deliberate test bugs of directed cases run after the mutant table, all
# of them unless MUTANTS or TEST_BUGS names rows. They are not drawn rows
# and take no waiver, so every one of them must be killed.
TEST_BUG_IDS = $(or $(TEST_BUGS),$(if $(MUTANTS),,$(shell awk -F'\t' '/^T/ {print $$1}' dv/mutants/test_bugs.tsv)))

mutants:
	@$(call need,$(SIM))
	@$(call have,dv/mutants/mutants.tsv dv/mutants/window_bugs.tsv)
	@mkdir -p build
	@printf '%s\n' $(MUTANT_IDS) | \
	  xargs -r -P $(MUTANT_JOBS) -n 1 env SIM_TEST='$(SIM_TEST_SHORT)' SIM_LINT='$(SIM_LINT)' \
	    bash -c 'dv/mutants/run.sh "$$0" || exit 255' | \
	  tee build/mutants.log | { grep '^MUTANT' || true; }
	@printf '%s\n' $(WINDOW_BUG_IDS) | \
	  xargs -r -P $(MUTANT_JOBS) -n 1 env SIM_TEST='$(SIM_TEST_SHORT)' SIM_LINT='$(SIM_LINT)' \
	    MUTANT_TABLE=dv/mutants/window_bugs.tsv bash -c 'dv/mutants/run.sh "$$0" || exit 255' | \
	  tee -a build/mutants.log | { grep '^MUTANT' || true; }
	@! grep -qE 'SURVIVED|no kill|time-out|is gone|does not build|not in any' build/mutants.log
	@# Each row runs in its own process, so the limit of two waivers is
	@# counted over the whole log.
	@test "$$(grep -c '^MUTANT .*: survived, waived' build/mutants.log)" -le 2
	@grep -c '^MUTANT' build/mutants.log | xargs printf 'mutants: %s rows run\n'
	@$(if $(TEST_BUG_IDS),$(MAKE) --no-print-directory test-bugs,true)
	@# A row that survives as proved equal stands only while its proof passes
	@$(if $(MUTANTS),true,$(MAKE) --no-print-directory mutants-equiv)

mutants-ci: mutants

test-bugs:
	@$(call need,$(SIM))
	@$(call have,dv/mutants/test_bugs.tsv)
	@mkdir -p build
	@printf '%s\n' $(TEST_BUG_IDS) | \
	  xargs -P $(MUTANT_JOBS) -n 1 env SIM_TEST='$(SIM_TEST_SHORT)' SIM_LINT='$(SIM_LINT)' MUTANT_TABLE=dv/mutants/test_bugs.tsv \
	    bash -c 'dv/mutants/run.sh "$$0" || exit 255' | \
	  tee build/test_bugs.log | grep '^MUTANT'
	@! grep -qE 'SURVIVED|: survived|no kill|time-out|is gone|does not build|not in any' build/test_bugs.log
	@grep -c '^MUTANT' build/test_bugs.log | xargs printf 'test bugs: %s rows run\n'

# Rows that no test can kill are proved equal to the design, and carry
# "proved:" in their last column. make mutants runs these proofs after the
# full table. EQUIV_MUTANTS are proved after reset by the equivalence checker,
# each as ID:TOP with the unit that holds the line and what drives it.
# FORMAL_MUTANTS are proved in a unit's proof harness, each as ID:PROOF,
# where formal/PROOF.sby holds the design and a renamed mutant copy side by
# side, because only the harness gives the unit its environment, or
# formal/PROOF.ys matches the two by name and proves them equal by induction.
EQUIV_MUTANTS  :=
FORMAL_MUTANTS := M10:mshr_mutant M37:mshr_mutant M39:mem_mutant M48:unpack_head_mutant

mutants-equiv:
	@$(call need,sby)
	@for m in $(FORMAL_MUTANTS); do \
	  printf '%s ' $${m%%:*}; formal/mutant_copy.sh $${m%%:*} build/mutant_equal && \
	  formal/prove.sh $${m#*:} build/mutant_equal/$${m%%:*} || exit 1; \
	done
	@for m in $(EQUIV_MUTANTS); do \
	  $(call need,$(SYNTH)); $(call need,$(EQUIV)); \
	  test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }; \
	  $(EQUIV_MUTANT) $${m%%:*} $${m#*:} || exit 1; \
	done

# One deliberate test bug per checker, each of which that checker must catch
# at the top level before any scoreboard check. CHECKER_BUGS may name rows.
CHECKER_BUG_IDS = $(or $(CHECKER_BUGS),$(shell awk -F'\t' '/^C/ {print $$1}' dv/mutants/checker_bugs.tsv))

checker-bugs:
	@$(call need,$(SIM))
	@$(call have,dv/mutants/checker_bugs.tsv)
	@mkdir -p build
	@printf '%s\n' $(CHECKER_BUG_IDS) | \
	  xargs -P 2 -n 1 env SIM_TEST='$(SIM_TEST_SHORT)' SIM_LINT='$(SIM_LINT)' MUTANT_TABLE=dv/mutants/checker_bugs.tsv \
	    dv/mutants/run.sh | tee build/checker_bugs.log | grep '^MUTANT'
	@! grep -qE 'SURVIVED|no kill|silent|time-out|is gone|does not build|not in any' \
	  build/checker_bugs.log

# ============================================================================
# Formal proofs at small sizes
# ============================================================================
# Each entry is FILE:TASK of formal/FILE.sby, or FILE for a file without
# tasks. A proof that fails, ends undecided or runs past its time-out fails
# the target, and so does a cover task whose event is not reached. The
# entries start in this order, the longest first, so that the short ones fill
# in beside them.
FORMAL_PROOFS := out_order:commit out_order:commit_cover out:intake mem:port mshr:table \
                 mshr:waiters_cover mshr:waiters fifo:flops_d5 mem:port_cover \
                 out:intake_cover fifo:flops_d4 fifo:ram_d64 disp:pool fifo:flops_d1 \
                 fifo:skid mem:page disp:split tally:lines tally:tuples
FORMAL_JOBS   ?= $(NPROC)

formal:
	@$(call need,sby); $(call need,yosys)
	@mkdir -p build/formal
	@printf '%s\n' $(FORMAL_PROOFS) | \
	  xargs -P $(FORMAL_JOBS) -n 1 bash -c 'formal/prove.sh "$$0" build/formal || true' | \
	  tee build/formal/summary.txt
	@passed=$$(grep -c '^PASS' build/formal/summary.txt); \
	  failed=$$(( $(words $(FORMAL_PROOFS)) - passed )); \
	  echo "formal: $$passed passed, $$failed failed"; \
	  test $$failed = 0

# ============================================================================
# Protocol models, outside CI
# ============================================================================
# Each model is compiled and checked apart. One that finds an error, fails to
# build or runs past MODEL_SECONDS fails the target.
MODELS := $(sort $(wildcard model/*.m))

model:
	@$(call need,$(RUMUR)); $(call need,$(CC))
	@test -n "$(MODELS)" || { echo "error: no model/*.m found" >&2; exit 1; }
	@mkdir -p build/model; failed=0; \
	for m in $(MODELS); do \
	  n=build/model/$$(basename $$m .m); \
	  if ! $(RUMUR) --output $$n.c $$m >$$n.log 2>&1 || \
	     ! $(CC) -std=c11 -O2 -mcx16 -o $$n $$n.c -lpthread >>$$n.log 2>&1; then \
	    echo "FAIL   $$m: does not build, see $$n.log"; failed=$$((failed + 1)); continue; \
	  fi; \
	  rc=0; timeout $(MODEL_SECONDS) $$n >>$$n.log 2>&1 || rc=$$?; \
	  if [ $$rc = 124 ]; then \
	    echo "FAIL   $$m: ran past $(MODEL_SECONDS) s"; failed=$$((failed + 1)); \
	  elif [ $$rc != 0 ] || ! grep -q "No error found" $$n.log; then \
	    echo "FAIL   $$m: error found, see $$n.log"; failed=$$((failed + 1)); \
	  else \
	    echo "PASS   $$m: $$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$n.log | tail -n 1 | xargs)"; \
	  fi; \
	done; \
	echo "$$(( $(words $(MODELS)) - failed )) passed, $$failed failed"; \
	test $$failed = 0

clean:
	rm -rf build

# ============================================================================
# Layout of the pnr build, outside CI
# ============================================================================
# make pnr synthesizes the whole pnr build and each top of PNR_TOPS from the
# pnr build list, lays each top out with the stock OpenROAD-flow-scripts flow
# at the WC and BC corners, proves the routed netlist equal to the RTL, prints
# the figures of every layout and runs the gate-level tests of the whole pnr
# netlist. Every step runs even after another fails, and make pnr fails when
# any step does. Each step is also a target of its own, per top where it has
# one, and make pnr-units runs the synthesis, layout and equivalence of
# PNR_TOPS alone.
PNR_LIST     := rtl/tg_pnr.f
PNR_DIR      := build/pnr
PNR_CONFIG   := pnr/config.mk
PNR_REPORT   := pnr/report.py
PNR_UNITS    := tg_regs tg_cmd tg_err tg_disp tg_out tg_cache tg_mem tg_lane
PNR_TOPS     ?= $(PNR_UNITS)
PNR_CORES    ?= 4

# Two layouts run at once, each followed by its own equivalence check. The
# largest layout peaks are 7.8 GB (tg_cache), 5.3 GB (tg_lane) and 4.0 GB
# (tg_mem), so two together stay near 13 GB of the machine's 24 GB, while a
# third would leave too little for the other work on the machine. The
# longest layouts start first, so that the small ones fill in beside them.
# Synthesis runs before any layout and one top at a time, because that of the
# whole default build peaks at 22.6 GB and that of the whole pnr build at 9.3
# GB.
PNR_JOBS     ?= 2
PNR_LONGEST  := tg_lane tg_cache tg_mem tg_out
PNR_ORDER     = $(filter $(PNR_TOPS),$(PNR_LONGEST)) $(filter-out $(PNR_LONGEST),$(PNR_TOPS))
PNR_FLOW      = $(PNR_DIR)/$(1)/flow
PNR_RESULTS   = $(PNR_DIR)/$(1)/flow/results/asap7/$(1)/base
GATE_DIR     := $(PNR_DIR)/gate
GATE_NETLIST := $(PNR_DIR)/tg_top/syn/netlist.v
GATE_TOP_x   := tg_tb_gate_x
GATE_TOP_triangle := tb
GATE_CELLS   := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-units pnr-synth pnr-layout pnr-equiv pnr-report pnr-gate pnr-gate-x pnr-gate-triangle
.PHONY: $(foreach s,synth layout equiv unit,$(addprefix pnr-$(s)-,$(PNR_UNITS) tg_top))

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k pnr-synth-tg_top pnr-units || status=1; \
	$(MAKE) --no-print-directory -k pnr-report pnr-gate || status=1; \
	if [ $$status != 0 ]; then echo "error: make pnr failed, see the steps above" >&2; exit 1; fi
	@echo "make pnr passed"

# Output is grouped per top, so each top's lines appear when its run ends
pnr-units:
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-synth-,$(PNR_ORDER)) || status=1; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) --output-sync=recurse \
	  $(addprefix pnr-unit-,$(PNR_ORDER)) || status=1; \
	exit $$status

# The flow's own make runs one step at a time. Under -j it stopped with no
# rule for 2_1_floorplan.sdc, a file that an earlier step leaves but that no
# rule makes. make warns that -j1 resets the job server, which is expected.
$(addprefix pnr-unit-,$(PNR_UNITS) tg_top): pnr-unit-%:
	@$(MAKE) --no-print-directory -j1 pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-equiv-$*

pnr-synth: $(addprefix pnr-synth-,$(sort $(PNR_TOPS) tg_top))
pnr-layout: $(addprefix pnr-layout-,$(PNR_TOPS))
pnr-equiv: $(addprefix pnr-equiv-,$(PNR_TOPS))
pnr-gate: pnr-gate-x pnr-gate-triangle

# The netlist and the SDC take the places of the flow's own synthesis
# results, which the layout run then marks as old (tools/tools.mk).
$(addprefix pnr-synth-,$(PNR_UNITS) tg_top): pnr-synth-%:
	@$(call need,$(SYNTH))
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call have,$(PNR_LIST) $(SYNTH_SDC) $(SYNTH_LIBS))
	@echo "pnr synth $*"
	@rm -rf $(PNR_DIR)/$*/syn && mkdir -p $(PNR_DIR)/$*/syn $(call PNR_RESULTS,$*)
	@$(call SYNTH_RUN,$*,$(PNR_LIST),$(SYNTH_SDC),$(PNR_DIR)/$*/syn/netlist.v,$(PNR_DIR)/$*/syn/stages,$(SYNTH_LIBS),$(SYNTH_DONT_USE)) \
	  >$(PNR_DIR)/$*/syn/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/$*/syn/synth.log; echo "error: synthesis of $* failed" >&2; exit 1; }
	@$(call have,$(PNR_DIR)/$*/syn/netlist.v)
	@$(call SYNTH_ESTIMATE,$(PNR_DIR)/$*/syn/synth.log)
	cp $(PNR_DIR)/$*/syn/netlist.v $(call PNR_RESULTS,$*)/1_2_yosys.v
	cp $(SYNTH_SDC) $(call PNR_RESULTS,$*)/1_2_yosys.sdc

$(addprefix pnr-layout-,$(PNR_UNITS) tg_top): pnr-layout-%:
	@$(call need,$(ROUTER))
	@$(call have,$(PNR_CONFIG) $(call PNR_RESULTS,$*)/1_2_yosys.v $(call PNR_RESULTS,$*)/1_2_yosys.sdc)
	@echo "pnr layout $*"
	@# A new layout starts from the synthesis results alone
	@rm -rf $(addprefix $(call PNR_FLOW,$*)/,logs reports objects)
	@find $(call PNR_RESULTS,$*) -type f ! -name '1_2_yosys.*' -delete
	@$(call LAYOUT_RUN,$(PNR_CONFIG),$*,$(call PNR_RESULTS,$*)/1_2_yosys.v,$(call PNR_FLOW,$*),$(PNR_CORES)) \
	  >$(PNR_DIR)/$*/layout.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/$*/layout.log; echo "error: layout of $* failed" >&2; exit 1; }

$(addprefix pnr-equiv-,$(PNR_UNITS) tg_top): pnr-equiv-%:
	@$(call need,$(SYNTH)); $(call need,$(EQUIV))
	@$(PNR_EQUIV) $* $(PNR_LIST) $(call PNR_RESULTS,$*)/6_final.v $(PNR_DIR)/$*/syn/stages \
	  $(PNR_DIR)/$*/equiv

# Figures of every layout per corner. It fails on a missing or unreadable
# figure, and on any unrouted net, router DRC violation or negative slack.
pnr-report:
	@$(call have,$(PNR_REPORT))
	@python3 $(PNR_REPORT) $(foreach t,$(PNR_TOPS),$(call PNR_FLOW,$(t))/reports/asap7/$(t)/base) \
	  | tee $(PNR_DIR)/report.txt

# ----------------------------------------------------------------------------
# Gate-level tests of the whole pnr netlist
# ----------------------------------------------------------------------------
# pnr-gate-x starts the netlist from unknown values and asserts that every
# control output is known once reset ends. pnr-gate-triangle runs the top
# testbench's triangle count against the C reference model on the netlist.
pnr-gate-x pnr-gate-triangle: pnr-gate-%:
	@$(call need,$(SIM))
	@$(call have,$(GATE_NETLIST) $(GATE_CELLS) dv/gate/$*.f $(MACRO_MODELS))
	@echo "pnr gate $*"
	@rm -rf $(GATE_DIR)/$* && mkdir -p $(GATE_DIR)/$*
	@cd $(GATE_DIR)/$* && $(call GATE_SIM,$(GATE_TOP_$*),$(CURDIR)/dv/gate/$*.f,$(addprefix $(CURDIR)/,$(GATE_NETLIST) $(MACRO_MODELS)) $(GATE_CELLS)) \
	  >sim.log 2>&1 || { tail -n 20 sim.log; echo "error: pnr-gate-$* failed" >&2; exit 1; }
	@! grep -qiE '^[%*]*[[:space:]]*(error|fatal)\b' $(GATE_DIR)/$*/sim.log || \
	  { grep -iE '(error|fatal)' $(GATE_DIR)/$*/sim.log | head; echo "error: pnr-gate-$* failed" >&2; exit 1; }
	@grep -q '^TEST PASSED' $(GATE_DIR)/$*/sim.log || \
	  { tail -n 20 $(GATE_DIR)/$*/sim.log; echo "error: pnr-gate-$* did not pass" >&2; exit 1; }
	@echo "pnr gate $*: passed"
