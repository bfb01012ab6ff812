# =============================================================================
# coverage.mk : Verilator line and branch coverage of the RTL
# =============================================================================

BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
TESTS_LIST ?= dv/tests.list
TB_LIST    ?= dv/top.f
TB_TOP     ?= dmg_tb_top
VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR    ?= $(BUILD)/coverage
COV_M      ?= 32
COV_JOBS   ?= 2
COV_MIN    ?= 90
COV_SEED   ?= 1
COV_ARGS   ?=

COV_SCRIPT  = $(PYTHON) dv/coverage/dmg_coverage.py --build $(COV_DIR) --m $(COV_M) \
              --jobs $(COV_JOBS) --min $(COV_MIN) --unit-seed $(COV_SEED) \
              --verilator $(VERILATOR) --verilator-coverage $(VERILATOR_COVERAGE) \
              --tests-list $(TESTS_LIST) --tb-list $(TB_LIST) --tb-top $(TB_TOP) \
              --exclusions dv/coverage/exclusions $(COV_ARGS)

.PHONY: coverage coverage-report

# Builds, runs, merges and reports, and fails below COV_MIN percent
coverage:
	@$(COV_SCRIPT)

# Report of the last merged data, with the current exclusions
coverage-report:
	@$(COV_SCRIPT) --report-only
