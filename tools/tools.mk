# ============================================================================
# tools.mk : Simulator, synthesis, equivalence and router commands
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM      := poppy

# One test. The test runner evaluates it in the shell with TOP, SEED and DUT
# set, then appends the file lists and the arguments of the test line. DUT -
# leaves every module in four states, so that the block starts from X. Such a
# run stops at its 50th error, because one unknown register can fail a
# checker on every later cycle.
SIM_TEST  = $(SIM) sim --top "$$TOP" --seed "$$SEED" \
            $$(if [ "$$DUT" = - ]; then echo --stop-after-errors 50; \
               else echo --two-state=random:"$$SEED" --two-state-module "$$DUT"; fi)

# The same, ended at the 50th error, for runs of deliberate checker bugs
# whose broken block would otherwise report on every cycle up to the watchdog.
SIM_TEST_SHORT = $(SIM_TEST) --stop-after-errors 50

# Parse and elaborate only, for the build check of a mutant copy. The file
# lists are appended.
SIM_LINT  = $(SIM) sim --lint-only --top tg_top

# ----------------------------------------------------------------------------
# Synthesis tool, lint of the design and synthesis
# ----------------------------------------------------------------------------
SYNTH    := gatesyn

# $(call ELAB_RUN,TOP,FILE_LISTS,MACRO_MODELS)
# Refuses latches, loops and undriven or multiply driven nets. The macro
# models are read as trusted black boxes, so only their ports count. The
# warning SV-276, a read whose index can pass the end of its array, fails the
# run too, because simulation gives x there and the netlist any value.
ELAB_RUN  = $(SYNTH) lint --top $(1) --rules chip --no-latches \
            $(foreach m,$(3),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
            $(addprefix -F ,$(2)) 2>&1 | \
            awk '{ print } /\[SV-276\]/ { past_end++ } \
              END { if (past_end) print "error: SV-276 was reported " past_end " times, reads that can pass the end of an array"; \
                    exit past_end > 0 }'

# $(call SYNTH_RUN,TOP,FILE_LIST,SDC,NETLIST,STAGE_DIR,LIBERTY_FILES[,DONT_USE])
# Liberty files go with the cells first and the macros last, because the first
# file sets the time unit. DONT_USE holds cell name patterns to bar.
SYNTH_RUN = $(SYNTH) --top $(1) $(foreach l,$(6),--lib $(l)) --sdc $(3) \
            $(foreach p,$(7),--dont-use '$(p)') \
            --threads $(NPROC) --same-polarity --stages $(5) -o $(4) -F $(2)

# $(call SYNTH_ESTIMATE,SYNTH_LOG) prints the cell count and the clock
# estimate from the log of SYNTH_RUN, and fails where the log has neither.
SYNTH_ESTIMATE = grep -h 'FLOW-040' $(1)

# $(call SYNTH_REPORT,TOP,NETLIST,SDC,SYNTH_LOG,LIBERTY_FILES)
# Times the written netlist against the SDC, counts its cells, registers and
# macros, and takes the layout estimate from the log of SYNTH_RUN. It prints
# the report and fails on any missing input or figure.
SYNTH_REPORT = $(SYNTH) tools/synth_report.tcl $(1) $(2) $(3) $(4) $(5)

# ----------------------------------------------------------------------------
# Equivalence checker and router
# ----------------------------------------------------------------------------
EQUIV    := eqcheck
ROUTER   := laypnr

# $(EQUIV_MUTANT) ID TOP proves the mutant row ID equal to the design after
# reset, with TOP as the top of both sides.
EQUIV_MUTANT = tools/mutant_equiv.sh

# ----------------------------------------------------------------------------
# Layout and gate-level runs
# ----------------------------------------------------------------------------
# $(call LAYOUT_RUN,CONFIG,TOP,NETLIST,WORK_HOME,CORES)
# The stock flow with laypnr in place of openroad. NETLIST already stands in
# the results folder as 1_2_yosys.v beside 1_2_yosys.sdc, and -o marks both as
# old, so the flow reads them as they are instead of running its synthesis.
LAYOUT_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(abspath $(1)) DESIGN_NAME=$(2) \
             SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
             NUM_CORES=$(5) OPENROAD_EXE=$$(command -v $(ROUTER)) \
             -o $(abspath $(dir $(3)))/1_2_yosys.v -o $(abspath $(dir $(3)))/1_2_yosys.sdc

# $(PNR_EQUIV) TOP LIST NETLIST STAGES DIR proves a routed netlist equal to
# the RTL of the build list, guided by the synthesis stages. The macros come
# from their Liberty files, because the stages do not define them.
PNR_EQUIV = tools/pnr_equiv.sh

# $(call GATE_SIM,TOP,TESTBENCH_LIST,FILES)
# A netlist in four states from unknown values, with the kit's cell models
# and no specify blocks, so the cells switch at the clock edge.
GATE_SIM  = $(SIM) sim --top $(1) --seed 1 -nospecify -F $(2) $(3)
