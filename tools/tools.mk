# =============================================================================
# tools.mk : simulator and synthesis commands for the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM         ?= poppy
SIM_THREADS ?= 1

# On an empty cache, t1_smoke at M = 256 took 207 s with one build thread
# and 119 s with two on a loaded machine, for the same 74 s of processor
# time, and the other runs of a build wait for its first, so builds get a
# second thread.
SIM_BUILD_THREADS ?= 2

# Runs of one file list, top and defines share one build, which the first run
# leaves in SIM_CACHE. Builds are keyed by their sources and options, so a
# changed file or a mutant on a copy gets a build of its own.
SIM_CACHE   ?= $(BUILD)/sim-cache

# $(call sim_run,file list,top,seed,defines and plusargs)
sim_run = $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
          $(if $(SIM_CACHE),--cache $(SIM_CACHE)) -f $(1) --top $(2) --seed $(3) $(4)

# Ends a run at its first error or failed assertion, for the mutant runs
SIM_FIRST_FAIL = --stop-after-errors 1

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

# $(call syn_run,file list,top,M,output folder,further macros NAME=VALUE)
syn_run = $(SYN) $(SYN_SCRIPT) $(1) $(2) $(3) $(4) $(SYN_THREADS) $(5)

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

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock flow of $(FLOW_HOME) with the router in place of its own, on the
# synthesized netlist. The flow redoes its synthesis steps unless make is told
# that the copied netlist and constraints are up to date.
PNR_EXE   ?= $(shell command -v laypnr)
PNR_CORES ?= 4

# Every path given is absolute, because the flow runs in the work folder.
# $(call pnr_run,config,top,netlist,results folder,work folder,targets)
pnr_run = cd $(5) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
          make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
          DMG_TOP=$(2) DMG_NETLIST=$(3) WORK_HOME=$(5) \
          OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
          -o $(4)/1_2_yosys.v -o $(4)/1_2_yosys.sdc $(6)

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# The checker refuses inputs in its own folder and paths through links, so a
# job runs in a real folder with its inputs copied one folder below.
EQ         ?= eqcheck
EQ_BUDGET  ?= 3600
EQ_THREADS ?= 4

# $(call eq_job,top,netlist,reference,stages,liberty,folder)
define eq_job
rm -rf $(6); mkdir -p $(6)/in; \
cp $(2) $(6)/in/netlist.v; cp $(3) $(6)/in/reference.v; cp $(3).boxes $(6)/in/reference.v.boxes; \
cp -r $(4) $(6)/in/stages; \
{ echo "input_paths:"; \
  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
  echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: ['$(5)']"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "budget_wall_s: $(EQ_BUDGET)"; \
  echo "report_json: report.json"; \
} > $(6)/job.yaml
endef

# $(call eq_run,folder)
eq_run = cd $(1) && $(EQ) --config job.yaml

# -----------------------------------------------------------------------------
# Layout and equivalence versions
# -----------------------------------------------------------------------------
PNR_VERSIONS = $(PNR_EXE) -version; $(EQ) --version
