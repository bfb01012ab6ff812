# =============================================================================
# tools.mk : simulator and synthesis commands for the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM         ?= poppy
SIM_THREADS ?= 1

# $(call sim_run,file list,top,seed,defines and plusargs)
sim_run = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
          -f $(1) --top $(2) --seed $(3) $(4)

# Random start state of every flop in the named module, drawn from the seed
# $(call sim_random_init,module,seed)
sim_random_init = --two-state=random:$(2) --two-state-module $(1)

# Netlist on the kit's cell models, four-state from X. The models' specify
# blocks are left out, so the run has zero delay and no timing check.
# $(call sim_gate_run,file list,netlist,cell models,top,seed,defines and plusargs)
sim_gate_run = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_THREADS) \
               -f $(1) $(2) $(foreach f,$(3),-v $(f)) -nospecify --top $(4) --seed $(5) $(6)

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------
SYN         ?= gatesyn
SYN_THREADS ?= 2

# The chip rules refuse undriven and multiply driven nets and combinational
# loops, and --no-latches adds latches. The top must have exactly the ports
# listed as in:NAME, out:NAME or with :WIDTH added.
# $(call syn_elab,file list,top,ports)
syn_elab = $(SYN) lint --top $(2) --rules chip --no-latches \
           --threads $(SYN_THREADS) -f $(1) \
           --ports '$(subst in:,i:,$(subst out:,o:,$(strip $(3))))'

# A finding in the log, whatever the exit code
SYN_FINDING = ^(Warning|Error|ERROR)

# -----------------------------------------------------------------------------
# Versions
# -----------------------------------------------------------------------------
TOOL_VERSIONS = $(SIM) --version; $(SYN) --version | head -n 1

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN_SCRIPT := tools/synth.tcl

# $(call syn_run,file list,top,M,output folder)
syn_run = $(SYN) $(SYN_SCRIPT) $(1) $(2) $(3) $(4) $(SYN_THREADS)

# Timing verdict of a synthesis log, from the note that times the layout
# estimate. A log without that note fails.
define syn_timing
awk '/\[FLOW-040\]/ { seen = 1; note = $$0 } \
  END { \
    if (!seen) { print "FAIL no timing note"; exit } \
    sub(/.*\[FLOW-040\] /, "", note); \
    if (note ~ / is met /) print "PASS " note; else print "FAIL " note; \
  }' $(1)
endef
