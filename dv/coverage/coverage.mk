# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================

BUILD              ?= build
PYTHON             ?= python3
VERILATOR          ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
TESTS_LIST         ?= dv/tests.list
TB_LIST            ?= dv/top.f
TB_TOP             ?= dmg_tb_top
TB_LIST_codec      ?= dv/top_codec.f
TB_LIST_loopback   ?= dv/loopback/loopback.f
TB_TOP_loopback    ?= dmg_lb_top
TEST_TIMEOUT       ?= 600

COV_DIR       ?= $(BUILD)/coverage
COV_M         ?= 32
COV_R         ?= $(or $(DMG_R),2)
COV_JOBS      ?= $(JOBS)
COV_MIN       ?= 90
COV_SEED      ?= 1
COV_BUILD_DIR := $(COV_DIR)/build
COV_RUN_DIR   := $(COV_DIR)/runs

# Covergroups of the test plan, section 3, each of which must be in the data.
# This is the one list of them, and a group added to the testbench is added
# here, one name a line.
COV_GROUPS    := cg_set \
                 cg_frame \
                 cg_error \
                 cg_output \
                 cg_reset \
                 cg_code \
                 cg_pause \
                 cg_info \
                 cg_j \
                 cg_j_edge \
                 cg_j_change \
                 cg_z \
                 cg_z_change \
                 cg_pair \
                 cg_context \
                 cg_wide \
                 cg_es_pass \
                 cg_es \
                 cg_punct \
                 cg_punct_frame

COV_FLAGS     := --binary --timing --assert --coverage-line --coverage-user \
                 --x-initial unique -Wno-fatal -Wno-lint -Wno-style

# Optimization of the fast C++ of a build, COV_OPT_NAME for build NAME (top,
# codec, loopback, unit-NAME) else COV_OPT. Unoptimized code builds faster
# and runs slower, so the better choice depends on the runs of that build.
COV_OPT       ?= -O0

# A random start state of every variable, drawn from +verilator+seed
COV_RANDOM_INIT := +verilator+rand+reset+2

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Lines of dv/tests.list with the word loopback run on the loopback testbench,
# and lines with the word codec on the variant A testbench, whose file list
# defines DMG_VARIANT_A. A missing file list fails the build and its runs.
COV_LIST_top      := $(TB_LIST)
COV_TOP_top       := $(TB_TOP)
COV_LIST_codec    := $(TB_LIST_codec)
COV_TOP_codec     := $(TB_TOP)
COV_LIST_loopback := $(TB_LIST_loopback)
COV_TOP_loopback  := $(TB_TOP_loopback)

cov_unit = $(patsubst unit-%,%,$(1))
cov_list = $(if $(filter unit-%,$(1)),dv/unit/$(call cov_unit,$(1)).f,$(COV_LIST_$(1)))
cov_top  = $(if $(filter unit-%,$(1)),$(call unit_top,$(call cov_unit,$(1))),$(COV_TOP_$(1)))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# make coverage runs the entries of COV_SELECTION, which make coverage-select
# writes from the data of every run. make coverage-full, or COV_SET=full, runs
# every line of dv/tests.list at COV_M and COV_R, named as in the regression,
# and every unit testbench with COV_SEED. Coverage is measured at R = 2, so the
# lines with the word r1 run in the regression alone. A line that is not NAME
# SEED M [ARG ...] fails, and so does an entry that matches no line or unit.
COV_SET       ?= selected
COV_SELECTION := dv/coverage/selected.list
COV_FILES     := $(if $(filter full,$(COV_SET)),,$(wildcard $(COV_SELECTION))) $(wildcard $(TESTS_LIST))

COV_LINES     := $(if $(wildcard $(TESTS_LIST)),$(shell awk -v m=$(COV_M) -v r=$(COV_R) -v set=$(COV_SET) \
                   -v selection=$(COV_SELECTION) ' \
                   FILENAME == selection { sub(/\#.*/, ""); \
                     if (NF == 2 && $$1 == "unit") { entries++; next } \
                     if (NF == 0) next; \
                     if ($$1 != "list" || NF < 4) { printf "badentry-%d\n", FNR; next } \
                     key = $$2; for (k = 3; k <= NF; k++) key = key " " $$k; \
                     wanted[key] = FNR; entries++; next } \
                   { sub(/\#.*/, "") } \
                   NF >= 3 && $$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ { \
                     if ($$3 != m) next; variant = "list"; rows = 2; \
                     for (k = 4; k <= NF; k++) if ($$k == "codec" || $$k == "loopback") variant = $$k; \
                     for (k = 4; k <= NF; k++) if ($$k == "r1") rows = 1; \
                     if (rows != r) next; \
                     key = $$1; for (k = 2; k <= NF; k++) key = key " " $$k; \
                     if (set != "full") { if (!(key in wanted) || (key in found)) next; found[key] = 1 } \
                     printf "%s-%d-%s-s%s-m%s\n", variant, FNR, $$1, $$2, $$3; next } \
                   NF > 0 { printf "badline-%d\n", FNR } \
                   END { \
                     if (set != "full" && !entries) print "no-selection"; \
                     for (key in wanted) if (!(key in found)) printf "unmatched-%d\n", wanted[key] }' $(COV_FILES)))
COV_A_LINES   := $(filter codec-%,$(COV_LINES))
COV_LB_LINES  := $(filter loopback-%,$(COV_LINES))
COV_B_LINES   := $(filter list-%,$(COV_LINES))
COV_CHECKS    := $(filter badline-% badentry-% unmatched-% no-selection,$(COV_LINES))
cov_run_of     = $(patsubst codec-%,list-%,$(patsubst loopback-%,list-%,$(1)))

# Unit testbenches of the selection, and entries naming none
COV_UNIT_ENTRIES := $(if $(filter full,$(COV_SET)),$(UNIT_NAMES),$(if $(wildcard $(COV_SELECTION)),$(shell \
                      awk '{ sub(/\#.*/, "") } NF == 2 && $$1 == "unit" { print $$2 }' $(COV_SELECTION))))
COV_UNITS     := $(filter $(UNIT_NAMES),$(COV_UNIT_ENTRIES))
COV_CHECKS    += $(addprefix nounit-,$(filter-out $(UNIT_NAMES),$(COV_UNIT_ENTRIES)))

# Runs of the longest build go first, so that build starts first.
COV_LIST_RUNS := $(call cov_run_of,$(COV_LB_LINES) $(COV_A_LINES)) $(COV_B_LINES) $(COV_CHECKS)
COV_RUNS      := $(or $(strip $(COV_LIST_RUNS)),no-tests) $(addprefix unit-,$(COV_UNITS))

COV_TOP_BUILDS := $(if $(COV_LB_LINES),loopback) $(if $(COV_A_LINES),codec) $(if $(COV_B_LINES),top)
COV_BUILDS     := $(COV_TOP_BUILDS) $(addprefix unit-,$(COV_UNITS))

# Each list run waits for its own build only.
$(foreach line,$(COV_LB_LINES) $(COV_A_LINES) $(COV_B_LINES),$(eval \
  $(COV_RUN_DIR)/$(call cov_run_of,$(line)).result: \
  $(COV_BUILD_DIR)/$(if $(filter list-%,$(line)),top,$(word 1,$(subst -, ,$(line)))).result))

# Build results are kept for the report, though make reaches some of them
# only through a pattern rule.
.SECONDARY: $(addprefix $(COV_BUILD_DIR)/,$(addsuffix .result,$(COV_BUILDS)))

# Runs the binary of build $(1) with seed $(2) and plusargs $(3), given the
# shell variables log, data and out, and sets verdict. As in the regression, a
# variant A run passes only when the coded frames it dumped pass the H check.
define cov_simulate
if ! grep -qs '^PASS' $(COV_BUILD_DIR)/$(1).result; then \
  verdict="FAIL testbench $(1) did not build"; \
else \
  rm -rf $$data $$out; mkdir -p $$out; \
  timeout -k 30 $(TEST_TIMEOUT) $(COV_BUILD_DIR)/$(1)/tb +verilator+seed+$(2) +OUT=$$out $(3) \
    +verilator+coverage+file+$$data > $$log 2>&1 || rc=$$?; \
  verdict=$$($(call sim_verdict,$$rc,$$log)); \
  errors=$$(grep -c '%Error' $$log || true); \
  dumps=$$(ls $$out/coded_*.txt 2>/dev/null || true); \
  case $$verdict in \
    PASS*) if [ $$errors -ne 0 ]; then verdict="FAIL $$errors errors in the log"; \
           elif [ ! -s $$data ]; then verdict="FAIL no coverage data"; \
           elif [ -z "$$dumps" ] && { [ $(1) = codec ] || [ $(1) = loopback ]; }; then \
             verdict="FAIL no coded frame dumped for the H check"; \
           elif [ -n "$$dumps" ] && ! $(PYTHON) dv/scripts/dmg_code.py $$dumps >> $$log 2>&1; then \
             verdict="FAIL H check of the coded frames"; fi ;; \
  esac; \
fi
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
COV_SCRIPT = $(PYTHON) dv/coverage/dmg_coverage.py $(COV_DIR)/merged.dat \
             --exclusions dv/coverage/exclusions --min $(COV_MIN) \
             --groups $(subst $(space),$(comma),$(strip $(COV_GROUPS)))

.PHONY: coverage coverage-full coverage-select coverage-select-again coverage-runs coverage-report

# Builds, runs, merges and reports the selected runs, or all with COV_SET=full
coverage:
	@rm -rf $(COV_RUN_DIR) $(COV_BUILD_DIR)/*.result $(COV_DIR)/merged.dat $(COV_DIR)/report.txt
	@mkdir -p $(COV_RUN_DIR) $(COV_BUILD_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(call sub_jobs,$(COV_JOBS)) coverage-runs || true; \
	echo "builds and runs took $$(($$(date +%s) - start)) s"
	@$(MAKE) --no-print-directory coverage-report

coverage-full:
	@$(MAKE) --no-print-directory COV_SET=full coverage

# Runs every run, then writes the cheapest set with the same hits. A failed
# full set still gets a selection when all its runs passed, and fails the
# target.
coverage-select:
	@rc=0; $(MAKE) --no-print-directory COV_SET=full coverage || rc=$$?; \
	$(MAKE) --no-print-directory coverage-select-again || rc=1; \
	exit $$rc

# Writes the selection again from the data of the last make coverage-full
coverage-select-again:
	@$(PYTHON) dv/coverage/dmg_cov_select.py --report $(COV_DIR)/report.txt --runs $(COV_RUN_DIR) \
	  --tests $(TESTS_LIST) --exclusions dv/coverage/exclusions --out $(COV_SELECTION)

coverage-runs: $(addprefix $(COV_RUN_DIR)/,$(addsuffix .result,$(COV_RUNS)))

# Merges the data of the passed runs and reports with the current exclusions.
# A failed or missing run, build or report fails the target.
coverage-report:
	@report=$(COV_DIR)/report.txt; failed=0; inputs=""; rc=0; \
	mkdir -p $(COV_DIR); echo "set $(COV_SET)" > $$report; \
	for build in $(COV_BUILDS); do \
	  echo "build $$build: $$(cat $(COV_BUILD_DIR)/$$build.result 2>/dev/null || echo FAIL no result)" >> $$report; \
	done; \
	for run in $(COV_RUNS); do \
	  result=$$(cat $(COV_RUN_DIR)/$$run.result 2>/dev/null || echo FAIL no result); \
	  echo "run $$run: $$result" >> $$report; \
	  case $$result in \
	    PASS*)  inputs="$$inputs $(COV_RUN_DIR)/$$run.dat" ;; \
	    KNOWN*) test -f $(COV_RUN_DIR)/$$run.dat && inputs="$$inputs $(COV_RUN_DIR)/$$run.dat" ;; \
	    *)      failed=$$((failed + 1)) ;; \
	  esac; \
	done; \
	echo >> $$report; \
	if [ -z "$$inputs" ]; then \
	  echo "problem: no run passed, so there is no data" >> $$report; rc=1; \
	elif ! $(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$inputs > $(COV_DIR)/merge.log 2>&1; then \
	  echo "problem: the merge failed, see $(COV_DIR)/merge.log" >> $$report; rc=1; \
	else \
	  $(COV_SCRIPT) >> $$report 2>&1 || rc=1; \
	fi; \
	if [ $$failed -ne 0 ]; then echo "problem: $$failed of $(words $(COV_RUNS)) runs failed" >> $$report; rc=1; fi; \
	if [ $$rc -eq 0 ]; then echo "coverage PASS" >> $$report; else echo "coverage FAIL" >> $$report; fi; \
	cat $$report; exit $$rc

# A build that fails leaves a FAIL result, which fails every run that needs it.
# The processor time of a build is that of every process it waited for, and
# the selection weighs builds by it.
$(COV_BUILD_DIR)/%.result:
	@mkdir -p $(COV_BUILD_DIR)/$*; $(if $(job_timer),$(call job_timer,$(basename $@).time);) log=$(COV_BUILD_DIR)/$*.log; rc=0; start=$$(date +%s); \
	list=$(call cov_list,$*); \
	if [ ! -f "$$list" ]; then \
	  verdict="FAIL file list $$list is missing"; \
	else \
	  TIMEFORMAT='%0U + %0S'; \
	  { time timeout -k 30 $(TEST_TIMEOUT) $(VERILATOR) $(COV_FLAGS) -MAKEFLAGS OPT_FAST=$(or $(COV_OPT_$*),$(COV_OPT)) \
	      -j 1 +define+DMG_R=$(COV_R) +define+DMG_M=$(COV_M) -f $$list --top-module $(call cov_top,$*) --Mdir $(COV_BUILD_DIR)/$* -o tb > $$log 2>&1 || rc=$$?; } \
	    2> $(COV_BUILD_DIR)/$*.cpu; \
	  cpu=$$(($$(cat $(COV_BUILD_DIR)/$*.cpu))); \
	  if [ $$rc -eq 0 ] && [ -x $(COV_BUILD_DIR)/$*/tb ]; then verdict="PASS built in $$(($$(date +%s) - start)) s, cpu $$cpu s"; \
	  else verdict="FAIL exit code $$rc, see $$log"; fi; \
	fi; \
	echo "$$verdict" > $@; echo "$${verdict%% *} build $*"

$(COV_RUN_DIR)/list-%.result:
	@mkdir -p $(@D); $(if $(job_timer),$(call job_timer,$(basename $@).time);) line=$(word 1,$(subst -, ,$*)); log=$(@D)/list-$*.log; data=$(@D)/list-$*.dat; out=$(@D)/list-$*; rc=0; \
	set -- $$(sed -n "$${line}p" $(TESTS_LIST) | sed 's/#.*//'); \
	name=$$1; seed=$$2; shift 3; build=top; args=""; known=""; \
	for arg in "$$@"; do \
	  case $$arg in \
	    random-init)    args="$$args $(COV_RANDOM_INIT)" ;; \
	    codec|loopback) build=$$arg ;; \
	    r1)             ;; \
	    known:?*)       known=$${arg#known:} ;; \
	    +*)             args="$$args $$arg" ;; \
	    *)              verdict="FAIL bad word $$arg"; $(report); exit 0 ;; \
	  esac; \
	done; \
	$(call cov_simulate,$$build,$$seed,+TEST=$$name $$args); \
	if [ -n "$$known" ] && [ "$${verdict%% *}" = FAIL ]; then verdict="KNOWN $$known, $$verdict"; fi; \
	$(report)

$(COV_RUN_DIR)/unit-%.result: $(COV_BUILD_DIR)/unit-%.result
	@mkdir -p $(@D); $(if $(job_timer),$(call job_timer,$(basename $@).time);) log=$(@D)/unit-$*.log; data=$(@D)/unit-$*.dat; out=$(@D)/unit-$*; rc=0; \
	$(call cov_simulate,unit-$*,$(COV_SEED),); \
	$(report)

$(COV_RUN_DIR)/badline-%.result:
	@mkdir -p $(@D); verdict="FAIL line $* of $(TESTS_LIST) is not NAME SEED M [ARG ...]"; \
	$(report)

$(COV_RUN_DIR)/no-tests.result:
	@mkdir -p $(@D); verdict="FAIL $(TESTS_LIST) holds no run at M = $(COV_M)"; \
	$(report)

$(COV_RUN_DIR)/no-selection.result:
	@mkdir -p $(@D); verdict="FAIL $(COV_SELECTION) is missing or holds no entry"; \
	$(report)

$(COV_RUN_DIR)/badentry-%.result:
	@mkdir -p $(@D); verdict="FAIL line $* of $(COV_SELECTION) is not list NAME SEED M [ARG ...] or unit NAME"; \
	$(report)

$(COV_RUN_DIR)/unmatched-%.result:
	@mkdir -p $(@D); verdict="FAIL line $* of $(COV_SELECTION) matches no line of $(TESTS_LIST) at M = $(COV_M), R = $(COV_R)"; \
	$(report)

$(COV_RUN_DIR)/nounit-%.result:
	@mkdir -p $(@D); verdict="FAIL unit testbench $* of $(COV_SELECTION) has no file list dv/unit/$*.f"; \
	$(report)
