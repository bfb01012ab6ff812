# =============================================================================
# formal.mk : proof tasks and mutant equivalence proofs at M = 8
# =============================================================================

SBY           ?= sby
FORMAL_DIR    := $(BUILD)/formal

# Each proof runs the tasks of formal/dmg_NAME.sby at R = 2, and NAME-r1 the
# tasks named r1_* of the same file at R = 1.
FORMAL_PROOFS := exit_order writeback encoder exit_order-r1 writeback-r1 settle settle-r1

# Every task is a make target of its own, so its time limit starts when the
# task starts. FORMAL_JOBS is the number of solver processes of one task, and
# with 1 the base case and the induction step run one after the other in the
# one job slot that make gave the task.
FORMAL_JOBS    ?= 1
FORMAL_TIMEOUT ?= 1800

# Proofs behind the mutant table: 20, 47, 57, 67, 69, 72 and 88 are equivalent, and 4 and 6
# differ only in tag bits that no unit reads (their full task fails by design)
MUTANT_PROOFS := mutant_20: mutant_47: mutant_4:valid_tag mutant_6:valid_tag mutant_57: mutant_67:amounts \
                 mutant_69: mutant_72: mutant_88:

# Tasks of a proof, those named r1_* for a proof NAME-r1
proof_file    = formal/dmg_$(word 1,$(subst -, ,$(1))).sby
proof_tasks   = $(shell awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF && $$1 !~ /^\#/ { print $$1 }' $(call proof_file,$(1)) \
                  2> /dev/null | $(if $(filter r1,$(word 2,$(subst -, ,$(1)))),grep '^r1_',grep -v '^r1_'))

# The tasks and mutant proofs that took longest in the last full run go
# first, longest first, so a parallel make does not end on them.
FORMAL_LONG   := mutant_88 writeback/w8_i2_jx writeback/w8_i2 writeback/z2_w4_i3 writeback/z6_w5_i3_jx \
                 writeback/w4_i3 writeback/w4_i3_j3 writeback/w5_i3 writeback/w9_i3 writeback/w16_i2 \
                 writeback/p8_z4_w16_i1 writeback/w12_i2_jx exit_order/p9_z6_w4_i1_jx mutant_57 \
                 exit_order/p12_w8_i2 exit_order/w16_i2 exit_order/p8_z4_w16_i1
long_first    = $(filter $(1),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(1))
FORMAL_ALL    := $(foreach p,$(FORMAL_PROOFS),$(addprefix $(p)/,$(or $(call proof_tasks,$(p)),no-task)))
FORMAL_TASKS  := $(call long_first,$(FORMAL_ALL))
FORMAL_MUTANT := $(foreach p,$(MUTANT_PROOFS),$(word 1,$(subst :, ,$(p))))

# Tasks of the full sweep alone (make formal-full), each left out of CI
# because a CI task reaches the same corners (Formal Proofs, section 5). Every
# other task, a new one included, runs in make formal, and a name here that is
# no task fails make formal.
FORMAL_SWEEP_ONLY := exit_order/w16_i2 exit_order/w4_i2 exit_order/w5_i3 exit_order/w8_i2 \
                     exit_order/w4_i2_j3 exit_order/w5_i3_jx exit_order/w8_i2_jx exit_order/z4_w5_i3 \
                     exit_order/p8_z2_w4_i1 exit_order/p8_z4_w4_i1_jx exit_order/p12_w8_i2 \
                     writeback/w12_i2_jx writeback/w4_i3 writeback/w5_i3 writeback/w8_i2 \
                     writeback/w4_i3_j3 writeback/w8_i2_jx writeback/z4_w8_i2 writeback/p8_z4_w4_i1 \
                     writeback/p8_z2_w4_i1_j3 \
                     exit_order-r1/r1_w4_i2 exit_order-r1/r1_w5_i3 exit_order-r1/r1_w8_i2 \
                     exit_order-r1/r1_w4_i2_j3 exit_order-r1/r1_w8_i2_jx exit_order-r1/r1_z4_w5_i3 \
                     exit_order-r1/r1_p8_z2_w4_i1 exit_order-r1/r1_p12_w4_i2 \
                     writeback-r1/r1_w4_i3 writeback-r1/r1_w5_i3 writeback-r1/r1_w8_i2 \
                     writeback-r1/r1_w4_i3_j3 writeback-r1/r1_z4_w8_i2 writeback-r1/r1_p8_z2_w4_i1_j3 \
                     encoder/p20 encoder/p20_j3 encoder/p20_z2 encoder/p16 encoder/p20_z4_j3 encoder/p8_z2 \
                     encoder/p12

FORMAL_CI      := $(filter-out $(FORMAL_SWEEP_ONLY),$(FORMAL_TASKS))
FORMAL_STALE   := $(filter-out $(FORMAL_ALL),$(FORMAL_SWEEP_ONLY))
PROOF_RUNS     := $(call long_first,$(FORMAL_CI) $(FORMAL_MUTANT))
PROOF_RUNS_ALL := $(call long_first,$(FORMAL_TASKS) $(FORMAL_MUTANT))

# Runs sby with the log $(1) and the arguments $(2) under FORMAL_TIMEOUT and
# sets rc. sby starts every solver in a process group of its own, which a
# signal to the group of timeout misses, so the run gets a session of its own
# and whatever is left in that session afterwards is killed. MAKEFLAGS is
# removed, so that sby takes no slot of the job server of make.
define formal_run
session=$$(mktemp); rc=0; \
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL setsid -w sh -c 'echo $$$$ > "$$0"; exec timeout -k 20 "$$@"' \
  $$session $(FORMAL_TIMEOUT) $(SBY) -f -j $(FORMAL_JOBS) $(2) > $(1) 2>&1 || rc=$$?; \
if [ -s $$session ]; then pkill -KILL -s $$(cat $$session) 2> /dev/null || true; fi; \
rm -f $$session
endef

.PHONY: formal formal-full formal-encoder

# Every task and mutant proof leaves a result, and a missing or failed one
# fails the target by name. Each proof also gets a summary, one line a task.
formal: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(PROOF_RUNS)))
	@$(call formal_report,$(PROOF_RUNS))

# Every task of every proof, outside CI
formal-full: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(PROOF_RUNS_ALL)))
	@$(call formal_report,$(PROOF_RUNS_ALL))

# Every task of the encoder proof alone
formal-encoder: $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(filter encoder/%,$(FORMAL_TASKS))))
	@$(call formal_report,$(filter encoder/%,$(FORMAL_TASKS)))

define formal_report
failed=0; \
for name in $(FORMAL_STALE); do \
  failed=$$((failed + 1)); echo "failed: FORMAL_SWEEP_ONLY names $$name, which is no task"; \
done; \
for proof in $(sort $(foreach r,$(1),$(if $(findstring /,$(r)),$(patsubst %/,%,$(dir $(r)))))); do \
  : > $(FORMAL_DIR)/$$proof.summary; \
done; \
for run in $(1); do \
  result=$$(cat $(FORMAL_DIR)/$$run.result 2> /dev/null || echo "FAIL no result"); \
  case $$run in */*) echo "formal $${run%%/*} $${run#*/}: $$result" >> $(FORMAL_DIR)/$${run%%/*}.summary ;; esac; \
  case $$result in PASS*) ;; *) failed=$$((failed + 1)); echo "failed: formal $$run ($$result)" ;; esac; \
done; \
echo "formal: $$(($(words $(1)) + $(words $(FORMAL_STALE)) - failed)) of $(words $(1)) tasks and mutant proofs passed, $$failed failed"; \
test $$failed -eq 0
endef

# A task passes when its status is PASS and its log names the proof method,
# complete by k-induction at the depth of the task or another complete method.
# A task in bmc mode is a bounded proof, and its verdict says so with its depth.
# Each task names its own folder, which keeps its status database apart,
# because tasks under one prefix share one database, and a task killed at its
# limit can leave it unwritable for the next task of that proof.
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D); rm -f $@; $(if $(job_timer),$(call job_timer,$(basename $@).time);) proof=$(patsubst %/,%,$(dir $*)); task=$(notdir $*); \
	file=$(call proof_file,$(patsubst %/,%,$(dir $*))); log=$(FORMAL_DIR)/$*.log; folder=$(@D)/sby_$$task; \
	if [ $$task = no-task ]; then \
	  verdict="FAIL no task of $$proof in $$file"; \
	else \
	  rm -rf $$folder; began=$$(date +%s); \
	  $(call formal_run,$$log,-d $$folder $$file $$task); \
	  seconds=$$(($$(date +%s) - began)); \
	  status=$$(cat $$folder/status 2> /dev/null || echo "no status"); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$folder/config.sby 2> /dev/null || true); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$folder/config.sby 2> /dev/null || true); \
	  how=$$(sed -n 's/.*summary: successful proof by \(.*\)\.$$/\1/p' $$folder/logfile.txt 2> /dev/null | head -n 1 || true); \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="FAIL time-out, stopped after $$seconds s (limit $(FORMAL_TIMEOUT) s)"; \
	  elif [ "$${status%% *}" != PASS ]; then verdict="FAIL $$status, exit code $$rc, $$seconds s"; \
	  elif [ "$$mode" = bmc ] && [ -n "$$depth" ]; then verdict="PASS bounded to depth $$depth, no complete proof, $$seconds s"; \
	  elif [ -z "$$how" ]; then verdict="FAIL $$status, no proof method in the log"; \
	  elif [ "$$how" = k-induction ]; then verdict="PASS complete by k-induction at depth $$depth, $$seconds s"; \
	  else verdict="PASS complete by $$how, $$seconds s"; fi; \
	fi; \
	echo "$$verdict" > $@; echo "formal $$proof $$task: $$verdict"

# A mutant proof, whose engine is PDR, passes on the exit code 0 of sby.
# Without a task every task of its file runs. The verdict names the file and
# task, which the mutant table compares with its own list of equivalence
# proofs.
$(FORMAL_DIR)/mutant_%.result: FORCE
	@mkdir -p $(@D); rm -f $@; $(if $(job_timer),$(call job_timer,$(basename $@).time);) log=$(FORMAL_DIR)/mutant_$*.log; \
	task=$(word 2,$(subst :, ,$(filter mutant_$*:%,$(MUTANT_PROOFS)))); began=$$(date +%s); \
	proof="formal/mutants/mutant_$*.sby$${task:+ $$task}"; \
	$(call formal_run,$$log,--prefix $(FORMAL_DIR)/mutant_$* $$proof); \
	seconds=$$(($$(date +%s) - began)); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict="FAIL time-out, stopped after $$seconds s (limit $(FORMAL_TIMEOUT) s)"; \
	elif [ $$rc -ne 0 ]; then verdict="FAIL exit code $$rc, $$seconds s"; grep -E 'DONE|failed assertion' $$log || true; \
	else verdict="PASS proved $$proof, $$seconds s"; fi; \
	echo "$$verdict" > $@; echo "formal mutant_$*: $$verdict"
