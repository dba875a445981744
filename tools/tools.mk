# ============================================================================
# tools.mk : Simulator, synthesis, equivalence and router commands
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
SIM      := poppy

# One test. The test runner evaluates it in the shell with TOP, SEED and DUT
# set, then appends the file lists and the arguments of the test line.
SIM_TEST  = $(SIM) sim --top "$$TOP" --seed "$$SEED" \
            --two-state=random:"$$SEED" --two-state-module "$$DUT"

# ----------------------------------------------------------------------------
# Synthesis tool, lint of the design and synthesis
# ----------------------------------------------------------------------------
SYNTH    := gatesyn

# $(call ELAB_RUN,TOP,FILE_LISTS,MACRO_MODELS)
# Refuses latches, loops and undriven or multiply driven nets. The macro
# models are read as trusted black boxes, so only their ports count.
ELAB_RUN  = $(SYNTH) lint --top $(1) --rules chip --no-latches \
            $(foreach m,$(3),--ours $(m) --blackbox $(basename $(notdir $(m)))) \
            $(addprefix -F ,$(2))

# $(call SYNTH_RUN,TOP,FILE_LIST,SDC,NETLIST,STAGE_DIR,LIBERTY_FILES)
# Liberty files go with the cells first and the macros last, because the first
# file sets the time unit.
SYNTH_RUN = $(SYNTH) --top $(1) $(foreach l,$(6),--lib $(l)) --sdc $(3) \
            --threads $(NPROC) --same-polarity --stages $(5) -o $(4) -F $(2)

# ----------------------------------------------------------------------------
# Equivalence checker and router
# ----------------------------------------------------------------------------
EQUIV    := eqcheck
ROUTER   := laypnr
