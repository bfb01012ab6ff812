# =============================================================================
# Makefile : lint, elaboration and regression of the codec
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

include tools/tools.mk

BUILD        ?= build
JOBS         ?= $(shell nproc 2>/dev/null || echo 2)
TEST_TIMEOUT ?= 1800
PYTHON       ?= python3

# Jobs option of a nested make: none under a parallel make, whose job server
# the nested make then shares, else -j of the argument
sub_jobs      = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(1))

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# Variant B is always shipped, variant A once its file list exists.
VARIANTS      := rx $(if $(wildcard rtl/dmg_codec.f),codec)
LIST_rx       := rtl/dmg_rx.f
TOP_rx        := dmg_rx_top
LIST_codec    := rtl/dmg_codec.f
TOP_codec     := dmg_codec_top

# Row processors of a build, the package default (2) unless DMG_R is given
DMG_R         ?=
R_DEFINE      := $(if $(DMG_R),+define+DMG_R=$(DMG_R))

# Lint and synthesis lint check the shipped build (M = 256, R = 2) and one
# build with one row processor (stem rx-m32-r1), because the builds at other
# M reach the same generate branches (Deming-LDPC Lint, section 2).
LINT_M        ?= 256
ELAB_M        ?= 256
LINT_R1_M     ?= 32
ELAB_R1_M     ?= 32

# Ports of the Deming-LDPC Interface, sections 2.1 to 2.3, as DIRECTION:NAME
# or DIRECTION:NAME:WIDTH at a given M, checked by the synthesis lint
calc          = $(shell echo $$(($(1))))
PORTS_COMMON  = in:clk in:rst_n \
                in:s_line_tvalid in:s_line_tdata:$(call calc,6 * $(1) / 8) in:s_line_tuser:2 in:s_line_tlast \
                in:apb_psel in:apb_penable in:apb_pwrite in:apb_paddr:12 in:apb_pwdata:32 \
                in:apb_pstrb:4 in:apb_pprot:3 out:apb_prdata:32 out:apb_pready out:apb_pslverr \
                out:irq
PORTS_rx      = $(call PORTS_COMMON,$(1)) \
                out:m_soft_tvalid out:m_soft_tdata:$(1) out:m_soft_tuser:4 out:m_soft_tlast
PORTS_codec   = $(call PORTS_COMMON,$(1)) \
                out:m_hard_tvalid out:m_hard_tdata:$(call calc,$(1) / 4) out:m_hard_tuser:4 out:m_hard_tlast \
                in:s_info_tvalid out:s_info_tready in:s_info_tdata:$(call calc,$(1) / 4) in:s_info_tlast \
                out:m_coded_tvalid out:m_coded_tdata:$(call calc,$(1) / 8) out:m_coded_tuser:2 out:m_coded_tlast

VERILATOR     ?= verilator
SLANG         ?= slang
LINT_WAIVERS  := rtl/dmg_lint.vlt

# A width cast that is exact at one M is needed at another, so slang's
# useless-cast warning is waived.
SLANG_WAIVERS := -Wno-useless-cast

# Every source of rtl/ is formatted with the formatter's default options.
# FORMAT_FLAGS is the one place for options, and column-aligned tables are
# kept between verilog_format: off and on comments.
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS   :=
FORMAT_FILES   := $(sort $(wildcard rtl/*.sv rtl/*.svh))

# -----------------------------------------------------------------------------
# Regression
# -----------------------------------------------------------------------------
TEST_DIR      := $(BUILD)/test
TESTS_LIST    := dv/tests.list
TB_LIST       := dv/top.f
TB_TOP        := dmg_tb_top
TB_DUT        := dmg_rx_top
TB_LIST_codec := dv/top_codec.f
TB_DUT_codec  := dmg_codec_top
TB_LIST_loopback := dv/loopback/loopback.f
TB_TOP_loopback  := dmg_lb_top
MODEL_LIST    := dv/model/model.f
MODEL_TOP     := dmg_model_selftest
MODEL_M       ?= 32
UNIT_M        ?= 32 8
UNIT_SEED     ?= 1

# Each dv/unit/NAME.f runs top dmg_NAME_tb at every UNIT_M, and a list that
# is already named dmg_NAME_tb.f runs top dmg_NAME_tb.
UNIT_NAMES    := $(basename $(notdir $(wildcard dv/unit/*.f)))
unit_top       = $(if $(filter dmg_%_tb,$(1)),$(1),dmg_$(1)_tb)
UNIT_RUNS     := $(foreach n,$(UNIT_NAMES),$(foreach m,$(UNIT_M),unit-$(n)-m$(m)))

# Every script under dv/ that takes --selftest runs it.
PY_SCRIPTS    := $(shell grep -l -- '--selftest' $(wildcard dv/*/*.py) /dev/null)
PY_RUNS       := $(foreach s,$(PY_SCRIPTS),py-$(basename $(notdir $(s))))

MODEL_RUNS    := $(if $(wildcard $(MODEL_LIST)),model-m$(MODEL_M),missing-model)

# The model list serves the testbench too, so the self-test top is added here
# unless the list names it.
MODEL_TEST    := dv/model/$(MODEL_TOP).sv
MODEL_SOURCES := $(MODEL_LIST) $(if $(shell grep -s $(notdir $(MODEL_TEST)) $(MODEL_LIST)),,$(MODEL_TEST))

# A line of dv/tests.list reads NAME SEED M [ARG ...], where an ARG is a
# plusarg, the word random-init (a random start state of every flop of the
# design), the word codec (the variant A testbench around dmg_codec_top) or
# the word loopback (a variant A transmitter feeding a far decoder), the word
# r1 (a build with one row processor, +define+DMG_R=1, where a line without
# it runs at R = 2 or at the DMG_R of the make line) or known:ID (a run that
# fails for the reason given in known issue ID, whose failure is reported as
# KNOWN and does not fail the target). Every
# run gets its own folder as +OUT, and a codec or loopback run passes only
# when its testbench dumped coded frames there (coded_*.txt) and every one of
# them passes the H check of dv/scripts/dmg_code.py. Blank lines and text from # on are skipped, and any other line fails
# as a run. A run is named list-LINE-NAME-sSEED-mM after its line number.
LIST_RUNS     := $(if $(wildcard $(TESTS_LIST)),$(shell awk '{ sub(/\#.*/, "") } \
                   NF >= 3 && $$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ { printf "list-%d-%s-s%s-m%s\n", NR, $$1, $$2, $$3; next } \
                   NF > 0 { printf "badline-%d\n", NR }' $(TESTS_LIST)),missing-tests)
LIST_RUNS     := $(or $(LIST_RUNS),empty-tests)
LIST_RUNS     += $(if $(wildcard $(TB_LIST)),,missing-testbench)

# The model's encoder and offline decoder against the galois H check and the
# NumPy port of the decoder, on the sets that dv/xcheck draws
XCHECK_M      ?= 32 256
XCHECK_SEED   ?= 1
XCHECK_SETS   := 0 1 2 3 4 5 6 7 8 9 10 11 12 13
XCHECK_RUNS   := $(foreach m,$(XCHECK_M),xcheck-m$(m))
comma         := ,
empty         :=
space         := $(empty) $(empty)
xcheck_cases   = $(subst $(space),$(comma),$(wildcard dv/tests/cases/llr_m$(1)_*.hex))

# The checks of the formal proofs, also run as concurrent assertions, the
# decoder's at R = 2 and R = 1
FORMAL_RUNS   := formal-sim-m8 formal-sim-m8-r1 formal-enc-sim-m8

# Build of each list run as RUN:BUILD, where BUILD names the testbench, M,
# the word r1 and, for random-init, the seed, because the simulator keys its
# kept builds by file list, top, defines and options.
LIST_BUILDS   := $(if $(wildcard $(TESTS_LIST)),$(shell awk '{ sub(/\#.*/, "") } \
                   NF >= 3 && $$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ { \
                     bench = "rx"; rows = ""; init = ""; \
                     for (i = 4; i <= NF; i++) { \
                       if ($$i == "codec") bench = "codec"; \
                       else if ($$i == "loopback" && bench != "codec") bench = "loopback"; \
                       else if ($$i == "r1") rows = "-r1"; \
                       else if ($$i == "random-init") init = "-init" $$2; \
                     } \
                     printf "list-%d-%s-s%s-m%s:%s-m%s%s%s\n", NR, $$1, $$2, $$3, bench, $$3, rows, init }' $(TESTS_LIST)))
SIM_BUILDS    := $(sort $(foreach pair,$(LIST_BUILDS),$(lastword $(subst :, ,$(pair)))))
build_runs     = $(patsubst %:$(1),%,$(filter %:$(1),$(LIST_BUILDS)))

# The simulator keeps a build when its first run ends, so runs of one build
# that start together each compile it. The first run of every build, its
# lead, therefore runs alone, and the other runs of that build wait for it
# without holding a job. A lead is the first run of its build named in
# SIM_LEADS, else the build's first line in the list. The leads named here
# were the shortest measured runs of their builds in the last regression.
SIM_LEADS     := list-%-lb_z_back_to_back-s86-m256 list-%-t_es_clean-s177-m256
build_lead     = $(firstword $(filter $(SIM_LEADS),$(call build_runs,$(1))) $(call build_runs,$(1)))
LEAD_RUNS     := $(foreach b,$(SIM_BUILDS),$(call build_lead,$(b)))
$(foreach b,$(SIM_BUILDS),$(foreach run,$(filter-out $(call build_lead,$(b)),$(call build_runs,$(b))), \
  $(eval $(TEST_DIR)/$(run).result: | $(TEST_DIR)/$(call build_lead,$(b)).result)))

# The long runs go first, so a parallel make does not end on them, behind
# the leads of their builds: those that took over two minutes in the last
# full regression, longest first, then the list runs at M = 256. The leads
# of the other builds follow them. The simulations are ranked by processor
# time.
LONG_RUNS     := list-%-lb_pauses-s41-m256 list-%-lb_sync_set-s38-m256 list-%-t_target-s28-m256 \
                 list-%-lb_j_change-s62-m256 list-%-t_target-s5-m256 \
                 list-%-lb_wp_change-s43-m256 list-%-lb_info_errors-s53-m256 list-%-t_codec_walk-s34-m256
ALL_RUNS      := $(filter %-m256,$(LIST_RUNS)) $(UNIT_RUNS) $(MODEL_RUNS) $(PY_RUNS) $(XCHECK_RUNS) \
                 $(FORMAL_RUNS) $(filter-out %-m256,$(LIST_RUNS))
RUNS          := $(filter %-m256,$(LEAD_RUNS)) $(foreach run,$(LONG_RUNS),$(filter $(run),$(ALL_RUNS))) \
                 $(filter-out %-m256,$(LEAD_RUNS)) $(filter-out $(LONG_RUNS) $(LEAD_RUNS),$(ALL_RUNS))
RESULTS       := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(RUNS)))

# Verdict of one simulation log: exit code 0, and the last line that ends in
# "N passed, N failed" counts at least one pass and no failure. Arguments are the
# exit code and the log.
define sim_verdict
awk -v rc=$(1) '/(^|[^0-9])[0-9]+ passed, [0-9]+ failed[[:space:]]*$$/ { passed = $$(NF - 3); failed = $$(NF - 1); seen = 1 } \
  END { \
    if (rc == 124 || rc == 137) print "FAIL time-out"; \
    else if (rc != 0) print "FAIL exit code " rc; \
    else if (!seen) print "FAIL no closing count"; \
    else if (failed != 0) print "FAIL " failed " failed"; \
    else if (passed == 0) print "FAIL nothing checked"; \
    else print "PASS " passed " passed"; \
  }' $(2)
endef

# Writes the verdict of one run and reports it, so the run itself never stops make
report = echo "$$verdict" > $@; echo "$${verdict%% *} $(basename $(notdir $@))"

# Stem NAME-mM of a unit target
stem_name = $(word 1,$(subst -m, ,$(1)))
stem_m    = $(word 2,$(subst -m, ,$(1)))

# Stem VARIANT-mM or VARIANT-mM-rR of a lint, elab or synthesis target, whose
# R is that of the stem, else that of the make line, else the package default
build_name   = $(word 1,$(subst -, ,$(1)))
build_m      = $(patsubst m%,%,$(word 2,$(subst -, ,$(1))))
build_r      = $(or $(patsubst r%,%,$(word 3,$(subst -, ,$(1)))),$(DMG_R))
build_lint   = $(if $(call build_r,$(1)),-DDMG_R=$(call build_r,$(1))) -DDMG_M=$(call build_m,$(1))
build_define = $(if $(call build_r,$(1)),+define+DMG_R=$(call build_r,$(1))) +define+DMG_M=$(call build_m,$(1))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: help lint elab test ber synth mutants versions clean

help:
	@echo "make lint      Verilator and slang on every shipped build, and at R = 1"
	@echo "make elab      synthesis lint of every shipped build, and at R = 1"
	@echo "make test      unit, model, script and top-level tests"
	@echo "make coverage  line, branch and cover point coverage at M = 32 and R = 2"
	@echo "make formal    SymbiYosys proofs at M = 8 that CI runs, the decoder at R = 2 and R = 1"
	@echo "make formal-full  every task of the SymbiYosys proofs, outside CI"
	@echo "make formal-encoder  every task of the encoder proof at M = 8 alone"
	@echo "make mutants   deliberate one-line RTL faults against their tests"
	@echo "make ber       BER study of the model"
	@echo "make synth     synthesis of every shipped top at M = $(SYNTH_M), slow corner, 96 MHz"
	@echo "               (SYNTH_R=1 for one row processor)"
	@echo "make gls       top-level tests on the synthesized netlists, from X"
	@echo "make pnr       layout of every shipped top at M = $(PNR_M), outside CI"
	@echo "make eqcheck   routed netlists against their RTL, after make pnr"
	@echo "make versions  versions of the simulator, synthesis, router and checker"
	@echo "make clean     remove $(BUILD)/"

versions:
	@$(TOOL_VERSIONS)
	@$(PNR_VERSIONS)
	@$(VERILATOR) --version
	@$(SLANG) --version

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# Every job of CI writes its start and end, in seconds since the epoch, to
# NAME.time beside its result, also when it fails. .ci/run adds them up.
job_timer = start=$$(date +%s.%N); trap 'echo "$$start $$(date +%s.%N)" > $(1)' EXIT

LINT_STAMPS := $(foreach v,$(VARIANTS),$(foreach m,$(LINT_M),$(BUILD)/lint/$(v)-m$(m).ok) \
                 $(foreach m,$(LINT_R1_M),$(BUILD)/lint/$(v)-m$(m)-r1.ok)) \
               $(BUILD)/lint/format.ok

lint: $(LINT_STAMPS)
	@echo "lint passed: $(strip $(VARIANTS)) at M = $(LINT_M), and at M = $(LINT_R1_M) with R = 1, format of rtl/"

# A file fails when the formatter's output differs from it, and also when
# the formatter reports anything, because it passes a file that it cannot
# parse through unchanged.
$(BUILD)/lint/format.ok: FORCE
	@mkdir -p $(@D)/format; rm -f $@
	@$(call job_timer,$(@D)/format.time); \
	command -v $(VERIBLE_FORMAT) > /dev/null || { echo "format: $(VERIBLE_FORMAT) is missing"; exit 1; }; \
	test -n "$(FORMAT_FILES)" || { echo "format: no source found in rtl/"; exit 1; }; \
	failed=0; \
	for file in $(FORMAT_FILES); do \
	  out=$(@D)/format/$$(basename $$file); rc=0; \
	  $(VERIBLE_FORMAT) $(FORMAT_FLAGS) $$file > $$out 2> $$out.err || rc=$$?; \
	  if [ $$rc -ne 0 ] || [ -s $$out.err ]; then \
	    failed=$$((failed + 1)); cat $$out.err; echo "format: $$file could not be formatted, exit code $$rc"; \
	  elif ! cmp -s $$out $$file; then \
	    failed=$$((failed + 1)); echo "format: $$file differs from the formatter's output"; \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "format: $$failed of $(words $(FORMAT_FILES)) files of rtl/ fail"; exit 1; fi; \
	touch $@; echo "format of $(words $(FORMAT_FILES)) files of rtl/ clean"

$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	@$(call job_timer,$(@D)/$*.time); \
	list=$(LIST_$(call build_name,$*)); top=$(TOP_$(call build_name,$*)); \
	test -f $$list || { echo "lint $*: $$list is missing"; exit 1; }; \
	timeout -k 30 $(TEST_TIMEOUT) $(VERILATOR) --lint-only -Wall --top-module $$top $(call build_lint,$*) \
	  $(LINT_WAIVERS) -f $$list > $(@D)/$*.verilator.log 2>&1 \
	  || { cat $(@D)/$*.verilator.log; echo "lint $*: Verilator failed"; exit 1; }; \
	timeout -k 30 $(TEST_TIMEOUT) $(SLANG) -q --error-limit=0 -Wextra $(SLANG_WAIVERS) -Werror --top $$top $(call build_lint,$*) \
	  -f $$list > $(@D)/$*.slang.log 2>&1 \
	  || { cat $(@D)/$*.slang.log; echo "lint $*: slang failed"; exit 1; }; \
	touch $@; echo "lint $* clean"

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------
ELAB_STAMPS := $(foreach v,$(VARIANTS),$(foreach m,$(ELAB_M),$(BUILD)/elab/$(v)-m$(m).ok) \
                 $(foreach m,$(ELAB_R1_M),$(BUILD)/elab/$(v)-m$(m)-r1.ok))

elab: $(ELAB_STAMPS)
	@echo "elab passed: $(strip $(VARIANTS)) at M = $(ELAB_M), and at M = $(ELAB_R1_M) with R = 1"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@$(call job_timer,$(@D)/$*.time); \
	list=$(LIST_$(call build_name,$*)); top=$(TOP_$(call build_name,$*)); \
	log=$(@D)/$*.log; \
	test -f $$list || { echo "elab $*: $$list is missing"; exit 1; }; \
	timeout -k 30 $(TEST_TIMEOUT) $(call syn_elab,$$list $(call build_define,$*),$$top,$(call PORTS_$(call build_name,$*),$(call build_m,$*))) \
	  > $$log 2>&1 \
	  || { cat $$log; echo "elab $*: refused"; exit 1; }; \
	if grep -E '$(SYN_FINDING)' $$log; then echo "elab $*: findings in $$log"; exit 1; fi; \
	touch $@; echo "elab $* clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every run leaves a result file, and the count below treats a missing or
# failed result as a failure. A run listed as a known issue is counted apart.
test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -k $(call sub_jobs,$(JOBS)) test-runs || true
	@passed=0; failed=0; known=0; \
	for run in $(RUNS); do \
	  result=$(TEST_DIR)/$$run.result; \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then \
	    passed=$$((passed + 1)); \
	  elif [ -f $$result ] && grep -q '^KNOWN' $$result; then \
	    known=$$((known + 1)); \
	    echo "known issue: $$run ($$(cat $$result))"; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "failed: $$run ($$(cat $$result 2>/dev/null || echo no result))"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed, $$known known issues"; \
	test $$failed -eq 0

.PHONY: test-runs
test-runs: $(RESULTS)

$(TEST_DIR)/unit-%.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/unit-$*.log; rc=0; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,dv/unit/$(call stem_name,$*).f,$(call unit_top,$(call stem_name,$*)),$(UNIT_SEED),$(R_DEFINE) +define+DMG_M=$(call stem_m,$*)) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	$(report)

$(TEST_DIR)/model-%.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/model-$*.log; rc=0; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,$(MODEL_SOURCES),$(MODEL_TOP),$(UNIT_SEED),$(R_DEFINE) +define+DMG_M=$(MODEL_M)) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	$(report)

$(TEST_DIR)/py-%.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/py-$*.log; rc=0; \
	script=$(filter %/$*.py,$(PY_SCRIPTS)); \
	timeout -k 30 $(TEST_TIMEOUT) $(PYTHON) $$script --selftest > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then verdict=PASS; elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="FAIL time-out"; \
	else verdict="FAIL exit code $$rc"; fi; \
	$(report)

$(TEST_DIR)/xcheck-m%.result:
	@$(call job_timer,$(basename $@).time); log=$(TEST_DIR)/xcheck-m$*.log; out=$(TEST_DIR)/xcheck-m$*; rc=0; \
	rm -rf $$out; mkdir -p $$out; \
	{ timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,dv/xcheck/xcheck.f,dmg_xcheck,$(XCHECK_SEED),$(R_DEFINE) +define+DMG_M=$* +OUT=$$out +SETS=$(words $(XCHECK_SETS)) +CASES=$(call xcheck_cases,$*)) \
	  && $(PYTHON) dv/scripts/dmg_code.py $(foreach s,$(XCHECK_SETS),$$out/set$(s)_code.txt) \
	  && $(foreach s,$(XCHECK_SETS),$(PYTHON) dv/scripts/dmg_ber.py --dump $$out/set$(s)_post.txt --llr $$out/set$(s)_llr.hex &&) true; \
	} > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then verdict=PASS; else verdict="FAIL exit code $$rc"; fi; \
	$(report)

$(TEST_DIR)/formal-sim-m8.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/formal-sim-m8.log; rc=0; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,formal/dmg_formal.f formal/dmg_formal_tb.sv,dmg_formal_tb,$(UNIT_SEED),$(R_DEFINE) +define+DMG_M=8) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	$(report)

$(TEST_DIR)/formal-sim-m8-r1.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/formal-sim-m8-r1.log; rc=0; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,formal/dmg_formal.f formal/dmg_formal_tb.sv,dmg_formal_tb,$(UNIT_SEED),+define+DMG_R=1 +define+DMG_M=8) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	$(report)

$(TEST_DIR)/formal-enc-sim-m8.result:
	@mkdir -p $(@D); $(call job_timer,$(basename $@).time); log=$(TEST_DIR)/formal-enc-sim-m8.log; rc=0; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,formal/dmg_enc_formal.f formal/dmg_enc_formal_tb.sv,dmg_enc_formal_tb,$(UNIT_SEED),$(R_DEFINE) +define+DMG_M=8) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	$(report)

$(TEST_DIR)/list-%.result:
	@$(call job_timer,$(basename $@).time); line=$(word 1,$(subst -, ,$*)); log=$(TEST_DIR)/list-$*.log; out=$(TEST_DIR)/list-$*; rc=0; \
	set -- $$(sed -n "$${line}p" $(TESTS_LIST) | sed 's/#.*//'); \
	name=$$1; seed=$$2; m=$$3; shift 3; \
	args=""; init=""; known=""; rows="$(R_DEFINE)"; list=$(TB_LIST); top=$(TB_TOP); dut=$(TB_DUT); coded=0; \
	case " $$* " in \
	  *" codec "*)    list=$(TB_LIST_codec); dut=$(TB_DUT_codec); coded=1 ;; \
	  *" loopback "*) list=$(TB_LIST_loopback); top=$(TB_TOP_loopback); coded=1 ;; \
	esac; \
	for arg in "$$@"; do \
	  case $$arg in \
	    random-init)    init="$(call sim_random_init,$$dut,$$seed)" ;; \
	    codec|loopback) ;; \
	    r1)             rows="+define+DMG_R=1" ;; \
	    known:?*)       known=$${arg#known:} ;; \
	    +*)             args="$$args $$arg" ;; \
	    *)              verdict="FAIL bad word $$arg"; $(report); exit 0 ;; \
	  esac; \
	done; \
	rm -rf $$out; mkdir -p $$out; \
	timeout -k 30 $(TEST_TIMEOUT) $(call sim_run,$$list,$$top,$$seed,$$rows +define+DMG_M=$$m +TEST=$$name +OUT=$$out $$args $$init) \
	  > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call sim_verdict,$$rc,$$log)); \
	if [ $$coded -eq 1 ] && [ "$${verdict%% *}" = PASS ]; then \
	  dumps=$$(ls $$out/coded_*.txt 2>/dev/null || true); \
	  if [ -z "$$dumps" ]; then verdict="FAIL no coded frame dumped for the H check"; \
	  elif ! $(PYTHON) dv/scripts/dmg_code.py $$dumps >> $$log 2>&1; then verdict="FAIL H check of the coded frames"; \
	  else verdict="$$verdict, $$(echo $$dumps | wc -w) coded dumps H-checked"; fi; \
	fi; \
	if [ -n "$$known" ] && [ "$${verdict%% *}" = FAIL ]; then verdict="KNOWN $$known, $$verdict"; fi; \
	$(report)

# A file that the regression needs and that is missing fails as a run.
$(TEST_DIR)/missing-%.result:
	@case $* in \
	  model)     verdict="FAIL $(MODEL_LIST) is missing" ;; \
	  tests)     verdict="FAIL $(TESTS_LIST) is missing" ;; \
	  testbench) verdict="FAIL $(TB_LIST) is missing" ;; \
	esac; \
	$(report)

$(TEST_DIR)/badline-%.result:
	@verdict="FAIL line $* of $(TESTS_LIST) is not NAME SEED M [ARG ...]"; \
	$(report)

$(TEST_DIR)/empty-tests.result:
	@verdict="FAIL $(TESTS_LIST) holds no run"; \
	$(report)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
include dv/coverage/coverage.mk
include dv/loopback/loopback.mk

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
include formal/formal.mk

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of
# the repository by dv/mutants/dmg_mutants.py, which runs mutant-test there.
# MUTANT_TEST is unit:NAME (dv/unit/NAME.f at M = 32) or top:TEST (the first
# line of dv/tests.list that runs TEST at M = 32 without the words r1 and
# known:ID). Its last line is the verdict: MUTANT-SURVIVED, MUTANT-KILLED,
# MUTANT-NO-BUILD or MUTANT-TIME-OUT. The run ends at its first error or
# failed assertion, which kills the mutant as the rest of the run would.
MUTANT_TEST ?=
MUTANT_LOG  ?= $(BUILD)/mutant.log
MUTANT_OUT  ?= $(BUILD)/mutant-out

.PHONY: mutants mutant-test

# Each mutant is a job of its own, so a parallel make runs the mutants beside
# the other checks. Their copies of the repository leave out the folders
# build and build-*, which is why BUILD must be named so here. Every test of
# the table also runs once on the sources as they are, and must pass there,
# because a test that fails without a mutant would kill every mutant. A
# survivor of dv/mutants/equivalent.tsv takes its proof from make formal,
# whose result the run waits for, so one make runs each proof once.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_EQUAL := dv/mutants/equivalent.tsv
MUTANT_DIR   := $(BUILD)/mutants
# The rows of the tests that took longest in their base runs go first: at
# M = 32, t_corners took 37 s and t_regs 7 s, the unit tests 4 to 7 s.
MUTANT_LONG  := top:t_corners
MUTANT_IDS   := $(if $(wildcard $(MUTANT_TABLE)),$(shell awk -F '\t' -v long="$(MUTANT_LONG)" \
                  '!/^\#/ && $$1 ~ /^[0-9]+$$/ { if (index(" " long " ", " " $$7 " ")) first = first " " $$1; else rest = rest " " $$1 } \
                  END { print first rest }' $(MUTANT_TABLE)))
MUTANT_BASES := $(if $(wildcard $(MUTANT_TABLE)),$(sort $(shell awk -F '\t' '!/^\#/ && $$1 ~ /^[0-9]+$$/ { sub(":", "-", $$7); print $$7 }' $(MUTANT_TABLE))))
MUTANT_PROVED := $(if $(wildcard $(MUTANT_EQUAL)),$(shell awk '!/^\#/ && $$1 ~ /^[0-9]+$$/ { print $$1 }' $(MUTANT_EQUAL)))

mutants: $(foreach base,$(MUTANT_BASES),$(MUTANT_DIR)/base_$(base).result) \
         $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/mutant_$(id).result)
	@case "$(notdir $(BUILD))" in build|build-*) ;; *) echo "mutants: BUILD must be build or build-NAME"; exit 1 ;; esac
	@test -n "$(strip $(MUTANT_IDS))" || { echo "mutants: no row in $(MUTANT_TABLE)"; exit 1; }
	@passed=0; failed=0; \
	for base in $(MUTANT_BASES); do \
	  result=$$(cat $(MUTANT_DIR)/base_$$base.result 2>/dev/null || echo "FAIL no result"); \
	  case $$result in PASS*) ;; *) failed=$$((failed + 1)); echo "test $$base fails without a mutant: $$result" ;; esac; \
	done; \
	for id in $(MUTANT_IDS); do \
	  result=$(MUTANT_DIR)/mutant_$$id.result; \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	  grep -h '^mutant ' $(MUTANT_DIR)/mutant_$$id.out 2>/dev/null || echo "mutant $$id: no verdict"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

$(foreach id,$(filter $(MUTANT_PROVED),$(MUTANT_IDS)),$(eval $(MUTANT_DIR)/mutant_$(id).result: $(FORMAL_DIR)/mutant_$(id).result))

$(MUTANT_DIR)/base_%.result: FORCE
	@mkdir -p $(@D); rm -f $@; rc=0; $(call job_timer,$(basename $@).time); \
	$(MAKE) --no-print-directory mutant-test MUTANT_TEST=$(subst -,:,$*) MUTANT_LOG=$(@D)/base_$*.log \
	  MUTANT_OUT=$(@D)/base_$* > $(@D)/base_$*.out 2>&1 || rc=$$?; \
	last=$$(tail -n 1 $(@D)/base_$*.out); \
	if [ $$rc -ne 0 ]; then verdict="FAIL exit code $$rc"; \
	elif [ "$$last" = MUTANT-SURVIVED ]; then verdict="PASS without a mutant"; \
	else verdict="FAIL $$last without a mutant"; fi; \
	$(report)

$(MUTANT_DIR)/mutant_%.result: FORCE
	@mkdir -p $(@D); rm -f $@; rc=0; $(call job_timer,$(basename $@).time); \
	$(PYTHON) dv/mutants/dmg_mutants.py run --only $* --jobs 1 --work $(MUTANT_DIR) --proofs $(FORMAL_DIR) \
	  > $(MUTANT_DIR)/mutant_$*.out 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then verdict=PASS; else verdict="FAIL exit code $$rc"; fi; \
	$(report)

mutant-test:
	@mkdir -p $(BUILD); kind=$(word 1,$(subst :, ,$(MUTANT_TEST))); name=$(word 2,$(subst :, ,$(MUTANT_TEST))); \
	if [ "$$kind" = unit ]; then \
	  command="$(call sim_run,dv/unit/$$name.f,$$(echo $(call unit_top,@@) | sed "s/@@/$$name/"),1,$(R_DEFINE) +define+DMG_M=32 $(SIM_FIRST_FAIL))"; \
	else \
	  set -- $$(sed 's/#.*//' $(TESTS_LIST) | awk -v t=$$name '$$1 == t && $$3 == 32 && !/ known:/ && !/[[:space:]]r1([[:space:]]|$$)/ { print; exit }'); \
	  [ -n "$$1" ] || { echo "no line of $(TESTS_LIST) runs $$name at M = 32"; echo MUTANT-NO-BUILD; exit 0; }; \
	  seed=$$2; shift 3; list=$(TB_LIST); top=$(TB_TOP); args="+OUT=$(MUTANT_OUT)"; mkdir -p $(MUTANT_OUT); \
	  for arg in "$$@"; do case $$arg in \
	    codec)    list=$(TB_LIST_codec) ;; \
	    loopback) list=$(TB_LIST_loopback); top=$(TB_TOP_loopback) ;; \
	    +*)       args="$$args $$arg" ;; \
	  esac; done; \
	  command="$(call sim_run,$$list,$$top,$$seed,$(R_DEFINE) +define+DMG_M=32 +TEST=$$name $$args $(SIM_FIRST_FAIL))"; \
	fi; \
	rc=0; timeout -k 30 $(TEST_TIMEOUT) $$command > $(MUTANT_LOG) 2>&1 || rc=$$?; \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then echo MUTANT-TIME-OUT; exit 0; fi; \
	if ! grep -qE '[0-9]+ passed, [0-9]+ failed' $(MUTANT_LOG) && grep -qE ': error:' $(MUTANT_LOG); then \
	  grep -E ': error:' $(MUTANT_LOG) | head -n 3; echo MUTANT-NO-BUILD; exit 0; fi; \
	verdict=$$($(call sim_verdict,$$rc,$(MUTANT_LOG))); echo "$$verdict"; \
	case "$$verdict" in PASS*) echo MUTANT-SURVIVED ;; *) echo MUTANT-KILLED ;; esac

# -----------------------------------------------------------------------------
# BER study, outside CI
# -----------------------------------------------------------------------------
# BER_ARGS=--report also writes the study page into doc/
BER_ARGS ?=
BER_JOBS ?= 3

ber:
	@mkdir -p $(BUILD)/ber
	$(PYTHON) dv/scripts/dmg_ber.py --study --jobs $(BER_JOBS) $(BER_ARGS) 2>&1 | tee $(BUILD)/ber/study.log

# -----------------------------------------------------------------------------
# Synthesis, outside CI
# -----------------------------------------------------------------------------
# Every shipped top, 256 is shipped and 32 is laid out. SYNTH_R=1 builds one
# row processor into stems such as rx-m256-r1, beside the shipped R = 2.
SYNTH_M      ?= 256
SYNTH_R      ?=
SYNTH_STAMPS := $(foreach v,$(VARIANTS),$(foreach m,$(SYNTH_M),$(BUILD)/synth/$(v)-m$(m)$(if $(SYNTH_R),-r$(SYNTH_R)).ok))

synth: $(SYNTH_STAMPS)
	@echo "synth passed: $(strip $(VARIANTS)) at M = $(SYNTH_M)$(if $(SYNTH_R), with R = $(SYNTH_R))"

# The script exits with 1 on an inferred memory or a macro, after its reports
$(BUILD)/synth/%.ok: FORCE
	@mkdir -p $(@D)
	@list=$(LIST_$(call build_name,$*)); top=$(TOP_$(call build_name,$*)); \
	out=$(@D)/$*; log=$$out.log; rc=0; rm -f $@; \
	test -f $$list || { echo "synth $*: $$list is missing"; exit 1; }; \
	$(call syn_run,$$list,$$top,$(call build_m,$*),$$out,$(if $(call build_r,$*),DMG_R=$(call build_r,$*))) > $$log 2>&1 || rc=$$?; \
	verdict=$$($(call syn_timing,$$log)); \
	echo "synth $*: timing $$verdict"; \
	if [ $$rc -ne 0 ]; then grep -v '^Note' $$log | tail -n 5; echo "synth $*: exit code $$rc"; exit 1; fi; \
	if grep -E '$(SYN_FINDING)' $$log; then echo "synth $*: findings in $$log"; exit 1; fi; \
	case "$$verdict" in PASS*) touch $@ ;; *) exit 1 ;; esac

# -----------------------------------------------------------------------------
# Gate-level tests, outside CI
# -----------------------------------------------------------------------------
# A line of dv/gls/tests.list reads NAME SEED M [ARG ...], where an ARG is a
# plusarg or the word codec (variant A). It runs the top-level testbench on
# the netlist that make synth writes at that M, on the kit's cell models from
# X, with the known-output check of dv/gls bound in. A netlist that is missing
# or older than rtl/, syn/ or the synthesis script is synthesized first. A run
# passes when the testbench passes, the known-output check passes and, on
# variant A, every coded frame passes the H check. Runs go one at a time,
# because two of them may need the same netlist.
GLS_DIR        := $(BUILD)/gls
GLS_TESTS      := dv/gls/tests.list
GLS_LIST_rx    := dv/gls/rx.f
GLS_LIST_codec := dv/gls/codec.f
GLS_CELL_DIR   := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_CELLS      := $(GLS_CELL_DIR)/sg13g2_stdcell.v $(GLS_CELL_DIR)/sg13g2_udp.v
GLS_TIMEOUT    ?= $(TEST_TIMEOUT)

GLS_RUNS      := $(if $(wildcard $(GLS_TESTS)),$(shell awk '{ sub(/\#.*/, "") } \
                   NF >= 3 && $$2 ~ /^[0-9]+$$/ && $$3 ~ /^[0-9]+$$/ { printf "gls-%d-%s-s%s-m%s\n", NR, $$1, $$2, $$3; next } \
                   NF > 0 { printf "gls-badline-%d\n", NR }' $(GLS_TESTS)),gls-missing)
GLS_RUNS      := $(or $(GLS_RUNS),gls-empty)
GLS_RESULTS   := $(addprefix $(GLS_DIR)/,$(addsuffix .result,$(GLS_RUNS)))

# Verdict of the known-output check from its closing line
define gls_known
awk '/^known outputs: / { seen = 1; fields = NF; start = $$3; reset = $$7; after = $$12; wrong = $$16 } \
  END { \
    if (!seen) print "FAIL no known-output summary"; \
    else if (fields != 17) print "FAIL known-output summary not understood"; \
    else if (start == 0) print "FAIL no control output unknown before reset, so the run did not start from X"; \
    else if (reset == 0 || after == 0) print "FAIL no cycle checked in reset or after it"; \
    else if (wrong != 0) print "FAIL " wrong " unknown or wrong control outputs"; \
    else print "PASS " reset " cycles in reset and " after " after release"; \
  }' $(1)
endef

.PHONY: gls gls-runs
gls:
	@rm -rf $(GLS_DIR)
	@mkdir -p $(GLS_DIR)
	@$(MAKE) --no-print-directory -k -j1 gls-runs || true
	@passed=0; failed=0; \
	for run in $(GLS_RUNS); do \
	  result=$(GLS_DIR)/$$run.result; \
	  if [ -f $$result ] && grep -q '^PASS' $$result; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "failed: $$run ($$(cat $$result 2>/dev/null || echo no result))"; \
	    grep -m 1 -A 4 '^ERROR' $(GLS_DIR)/$$run.log 2>/dev/null || true; \
	    grep -m 1 '^known check: cycle' $(GLS_DIR)/$$run.log 2>/dev/null || true; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

gls-runs: $(GLS_RESULTS)

$(GLS_DIR)/gls-badline-%.result:
	@mkdir -p $(@D); verdict="FAIL line $* of $(GLS_TESTS) is not NAME SEED M [ARG ...]"; \
	$(report)

$(GLS_DIR)/gls-missing.result:
	@mkdir -p $(@D); verdict="FAIL $(GLS_TESTS) is missing"; \
	$(report)

$(GLS_DIR)/gls-empty.result:
	@mkdir -p $(@D); verdict="FAIL $(GLS_TESTS) holds no run"; \
	$(report)

$(GLS_DIR)/gls-%.result:
	@mkdir -p $(@D); line=$(word 1,$(subst -, ,$*)); log=$(GLS_DIR)/gls-$*.log; out=$(GLS_DIR)/gls-$*; rc=0; \
	set -- $$(sed -n "$${line}p" $(GLS_TESTS) | sed 's/#.*//'); \
	name=$$1; seed=$$2; m=$$3; shift 3; \
	variant=rx; args=""; \
	for arg in "$$@"; do \
	  case $$arg in \
	    codec) variant=codec ;; \
	    +*)    args="$$args $$arg" ;; \
	    *)     verdict="FAIL bad word $$arg"; $(report); exit 0 ;; \
	  esac; \
	done; \
	if [ $$variant = codec ]; then list=$(GLS_LIST_codec); top=$(TOP_codec); \
	else list=$(GLS_LIST_rx); top=$(TOP_rx); fi; \
	for cells in $(GLS_CELLS); do \
	  test -f $$cells || { verdict="FAIL cell models $$cells missing"; $(report); exit 0; }; \
	done; \
	netlist=$(BUILD)/synth/$$variant-m$$m/$$top.v; \
	if [ ! -f $$netlist ] || [ -n "$$(find rtl syn $(SYN_SCRIPT) -type f -newer $$netlist | head -n 1)" ]; then \
	  $(MAKE) --no-print-directory $(BUILD)/synth/$$variant-m$$m.ok \
	    || { verdict="FAIL synthesis of $$top at M = $$m"; $(report); exit 0; }; \
	fi; \
	rm -rf $$out; mkdir -p $$out; start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) $(call sim_gate_run,$$list,$$netlist,$(GLS_CELLS),$(TB_TOP),$$seed,$(R_DEFINE) +define+DMG_M=$$m +TEST=$$name +OUT=$$out $$args) \
	  > $$log 2>&1 || rc=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	bench=$$($(call sim_verdict,$$rc,$$log)); \
	if [ $$variant = codec ] && [ "$${bench%% *}" = PASS ]; then \
	  dumps=$$(ls $$out/coded_*.txt 2>/dev/null || true); \
	  if [ -z "$$dumps" ]; then bench="FAIL no coded frame dumped for the H check"; \
	  elif ! $(PYTHON) dv/scripts/dmg_code.py $$dumps >> $$log 2>&1; then bench="FAIL H check of the coded frames"; \
	  else bench="$$bench, $$(echo $$dumps | wc -w) coded dumps H-checked"; fi; \
	fi; \
	known=$$($(call gls_known,$$log)); \
	if [ "$${bench%% *}" = PASS ] && [ "$${known%% *}" = PASS ]; then \
	  verdict="PASS $${bench#PASS }; known outputs $${known#PASS }; $$seconds s"; \
	else \
	  verdict="FAIL testbench $$bench; known outputs $$known; $$seconds s"; \
	fi; \
	$(report)

.PHONY: FORCE
FORCE:

# -----------------------------------------------------------------------------
# Layout and equivalence at M = 32, outside CI
# -----------------------------------------------------------------------------
# Each top is synthesized at M = 32, then placed, routed, filled and streamed
# out from syn/layout/config.mk, one top at a time. The report script fails
# on a missing report or a line that it cannot read.
PNR_M        := 32
PNR_VARIANTS ?= $(VARIANTS)
PNR_CONFIG   := syn/layout/config.mk
PNR_PLATFORM := ihp-sg13g2
PNR_DIR      := $(BUILD)/pnr
PNR_REPORT   := syn/layout/layout_report.py
EQ_DIR       := $(BUILD)/eqcheck
EQ_LIB       := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

pnr_results = $(abspath $(PNR_DIR)/$(1))/results/$(PNR_PLATFORM)/$(TOP_$(1))/base

.PHONY: pnr pnr-report eqcheck
pnr: $(foreach v,$(PNR_VARIANTS),$(PNR_DIR)/$(v).ok)
	@$(MAKE) --no-print-directory pnr-report

pnr-report:
	@$(PYTHON) $(PNR_REPORT) $(foreach v,$(PNR_VARIANTS),$(TOP_$(v))=$(PNR_DIR)/$(v))

# The synthesis stamp is kept, although make takes it for an intermediate
.PRECIOUS: $(BUILD)/synth/%.ok

# The flow's verdict is its exit code, the report script's is the layout's
$(PNR_DIR)/%.ok: $(BUILD)/synth/%-m$(PNR_M).ok
	@test -n "$(FLOW_HOME)" || { echo "pnr $*: FLOW_HOME is not set"; exit 1; }
	@top=$(TOP_$*); work=$(abspath $(PNR_DIR)/$*); results=$(call pnr_results,$*); \
	synth=$(BUILD)/synth/$*-m$(PNR_M); netlist=$$work/synth/$$top.v; rm -f $@; \
	rm -rf $$work; mkdir -p $$results $$work/synth; \
	cp -r $$synth/$$top.v $$synth/reference.v $$synth/reference.v.boxes $$synth/stages $$work/synth/; \
	cp $$netlist $$results/1_2_yosys.v; cp syn/dmg.sdc $$results/1_2_yosys.sdc; \
	git rev-parse HEAD > $$work/source.txt; \
	git status --porcelain -- rtl syn tools >> $$work/source.txt; \
	echo "pnr $*: layout of $$top in $$work"; \
	start=$$(date +%s); rc=0; \
	( $(call pnr_run,$(abspath $(PNR_CONFIG)),$$top,$$netlist,$$results,$$work,finish) ) > $$work/flow.log 2>&1 || rc=$$?; \
	echo "wall $$(( $$(date +%s) - start ))" > $$work/run_time.txt; \
	if [ $$rc -ne 0 ]; then tail -n 20 $$work/flow.log; echo "pnr $*: flow exit code $$rc"; exit 1; fi; \
	$(PYTHON) $(PNR_REPORT) $$top=$$work; \
	touch $@

# Each routed netlist against the reference that synthesis wrote beside it
eqcheck: $(foreach v,$(PNR_VARIANTS),$(EQ_DIR)/$(v).ok)
	@echo "eqcheck passed: $(foreach v,$(PNR_VARIANTS),$(TOP_$(v)))"

$(EQ_DIR)/%.ok: FORCE
	@top=$(TOP_$*); folder=$(abspath $(EQ_DIR)/$*); synth=$(abspath $(PNR_DIR)/$*/synth); \
	netlist=$(call pnr_results,$*)/6_final.v; rm -f $@; \
	for file in $$netlist $$synth/reference.v $$synth/reference.v.boxes $$synth/stages; do \
	  test -e $$file || { echo "eqcheck $*: $$file is missing"; exit 1; }; \
	done; \
	$(call eq_job,$$top,$$netlist,$$synth/reference.v,$$synth/stages,$(EQ_LIB),$$folder); \
	rc=0; ( $(call eq_run,$$folder) ) > $$folder/eqcheck.log 2>&1 || rc=$$?; \
	tail -n 5 $$folder/eqcheck.log; \
	if [ $$rc -ne 0 ]; then echo "eqcheck $*: exit code $$rc, not proved"; exit 1; fi; \
	echo "eqcheck $*: proved"; touch $@
