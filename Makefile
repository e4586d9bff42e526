# =============================================================================
# Makefile : lint, test, coverage, elaboration and mutant targets
# =============================================================================

include tools/tools.mk

SHELL   := bash
PYTHON  ?= python3
BUILD   ?= build
TESTS   ?=

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

list_files   = $(shell grep -v -E '^\s*(//|\#|-|\+|$$)' $(1))
LINK_FILES  := $(call list_files,rtl/link.f)
MODEL_FILES := $(call list_files,rtl/sim_models.f)
WAIVERS     := rtl/lint_waivers.vlt
SLANG_WAIVERS := $(shell sed -n 's#^// slang \(-Wno-[a-z-]*\).*#\1#p' $(WAIVERS))

# Link top, or until it lands every module that no other module instantiates.
MODULES   := $(shell sed -n -E 's/^\s*module\s+(\w+).*/\1/p' $(LINK_FILES))
LINK_TOPS := $(strip $(if $(filter pz_link_top,$(MODULES)),pz_link_top,\
               $(foreach m,$(MODULES),$(if $(shell grep -l -E '^\s*$(m)(\s|\#|$$)' $(LINK_FILES)),,$(m)))))

.PHONY: ci lint lint-link lint-term vectors vectors-long test test-long elab mutants mutants-draw coverage accuracy toggles formal synth synth-term pnr gatelevel gate-fault clean

# Cores this make may use, which taskset and CI runners can narrow
NPROC := $(shell nproc)

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------

# The steps run in this order and the first that fails stops the run. Coverage
# reads the data that test leaves. The test summary closes the run, so it is
# the last line CI reads.
CI_STEPS := lint vectors test elab formal mutants coverage
CI_TIMES  = $(BUILD)/ci_times.txt

# Each step's wall clock and the CPU seconds (user and system) of everything it
# ran go to CI_TIMES. The shell's own timer reports on descriptor 2, so the
# step's errors take descriptor 3 past it.
ci:
	@mkdir -p $(BUILD) && rm -f $(CI_TIMES)
	@printf '%-10s %8s %8s\n' step 'wall (s)' 'cpu (s)' > $(CI_TIMES)
	@for step in $(CI_STEPS); do \
	  TIMEFORMAT='%R %U %S'; \
	  { time $(MAKE) --no-print-directory $$step 2>&3; } 3>&2 2> $(BUILD)/ci_step_time; status=$$?; \
	  read wall user system < $(BUILD)/ci_step_time; \
	  cpu=$$(awk "BEGIN { print $$user + $$system }"); \
	  printf '%-10s %8.0f %8.0f  exit %d\n' $$step $$wall $$cpu $$status >> $(CI_TIMES); \
	  echo "ci: $$step took $$wall s and $$cpu CPU s on $(NPROC) cores, exit $$status"; \
	  if test $$status != 0; then cat $(CI_TIMES); exit $$status; fi; \
	done
	@echo "ci: seconds per step on $(NPROC) cores"
	@cat $(CI_TIMES)
	@cat $(BUILD)/tests/summary.txt

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# Each build is also linted below its shipped size, where widths that follow
# N_MAX are narrowest. The size targets stay off .PHONY, which would keep the
# pattern rules from matching them.
LINT_SIZES := lint-link-n32 lint-link-n64 lint-term-n32 lint-term-n64

# The dataflow optimizer only rewrites logic, and took a third of each link
# run, so lint turns it off.
VERILATOR_LINT := verilator --lint-only -Wall -fno-dfg $(WAIVERS)

lint:
	@$(MAKE) --no-print-directory -j$(NPROC) -Otarget lint-link $(LINT_SIZES) lint-term

lint-link:
	@echo "lint: link build, tops: $(or $(LINK_TOPS),none yet (package only))"
	$(foreach top,$(or $(LINK_TOPS),-),$(VERILATOR_LINT) \
	  -f rtl/sim_models.f -f rtl/link.f $(if $(LINK_TOPS),--top-module $(top)) &&) true
	slang -Wextra -Wpedantic -Werror $(SLANG_WAIVERS) -f rtl/sim_models.f -f rtl/link.f \
	  $(foreach top,$(LINK_TOPS),--top $(top))

lint-term:
ifneq ($(wildcard rtl/term.f),)
	$(VERILATOR_LINT) -f rtl/sim_models.f -f rtl/term.f --top-module pz_term_top
	slang -Wextra -Wpedantic -Werror $(SLANG_WAIVERS) -f rtl/sim_models.f -f rtl/term.f --top pz_term_top
else
	@echo "lint: FAIL, rtl/term.f does not exist yet, terminal build not linted"
	@false
endif

lint-link-n%:
	$(VERILATOR_LINT) -f rtl/sim_models.f -f rtl/link.f --top-module pz_link_top -GN_MAX=$*
	slang -Wextra -Wpedantic -Werror $(SLANG_WAIVERS) -f rtl/sim_models.f -f rtl/link.f \
	  --top pz_link_top -G N_MAX=$*

lint-term-n%:
	$(VERILATOR_LINT) -f rtl/sim_models.f -f rtl/term.f --top-module pz_term_top -GN_MAX=$*
	slang -Wextra -Wpedantic -Werror $(SLANG_WAIVERS) -f rtl/sim_models.f -f rtl/term.f \
	  --top pz_term_top -G N_MAX=$*

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------

ELAB_BLACKBOX ?=

elab:
ifeq ($(LINK_TOPS),)
	@echo "elab: FAIL, rtl/link.f holds no module yet, so there is no top to elaborate"
	@false
else
	@echo "elab: $(if $(filter pz_link_top,$(LINK_TOPS)),link top,no link top yet, unit tops): $(LINK_TOPS)"
	$(foreach top,$(LINK_TOPS),$(call ELAB_LINT,$(top),rtl/link.f,$(MODEL_FILES),$(ELAB_BLACKBOX)) &&) true
endif
ifneq ($(wildcard rtl/term.f),)
	@echo "elab: terminal top: pz_term_top"
	$(call ELAB_LINT,pz_term_top,rtl/term.f,$(MODEL_FILES),$(ELAB_BLACKBOX))
else
	@echo "elab: FAIL, rtl/term.f does not exist yet, terminal build not elaborated"
	@false
endif

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

export SIM_CMD

# Test vectors from the reference model, at the paths the test list names.
# Each set is written once, on all cores, and again only when a generator,
# a case file or the model changes, so that test and mutants share them.
VECTORS       := build/vectors
VECTOR_INPUTS := $(wildcard dv/tests/gen_*.py dv/tests/cases/*.json dv/model/pzmodel/*.py)

VECTOR_SETS                  := link term hi_engine_32.vec hi_engine_256.vec hi_engine.vec \
                                link_n64 term_n64 enc enc_256
VECTOR_SETS                  += tp_dec
LONG_VECTOR_SETS             := link_long link_n32
VECTOR_GEN_link              := gen_link.py
VECTOR_GEN_link_long         := gen_link.py --cases dv/tests/cases/link_long.json
VECTOR_GEN_link_n64          := gen_link.py --n-max 64
VECTOR_GEN_link_n32          := gen_link.py --n-max 32
VECTOR_GEN_term              := gen_term.py
VECTOR_GEN_term_n64          := gen_term.py --n-max 64
VECTOR_GEN_hi_engine.vec     := gen_engine.py
VECTOR_GEN_hi_engine_256.vec := gen_engine.py --n-max 256
VECTOR_GEN_hi_engine_32.vec  := gen_engine.py --n-max 32
VECTOR_GEN_enc               := gen_enc.py
VECTOR_GEN_enc_256           := gen_enc.py --n-max 256
VECTOR_GEN_tp_dec            := gen_tp_dec.py

vectors:
	@$(MAKE) --no-print-directory -s -j$(NPROC) -Otarget $(VECTOR_SETS:%=$(VECTORS)/.%.done)

vectors-long:
	@$(MAKE) --no-print-directory -s -j$(NPROC) -Otarget $(LONG_VECTOR_SETS:%=$(VECTORS)/.%.done)

$(VECTORS)/.%.done: $(VECTOR_INPUTS)
	@rm -f $@
	$(PYTHON) dv/tests/$(VECTOR_GEN_$*) --out $(VECTORS)/$*
	@touch $@

test: vectors
	$(PYTHON) dv/run_tests.py --build $(BUILD)/tests $(TESTS)

# Cases kept out of CI for its time, each listed with its reason in the test
# plan. They share no build folder with make test.
test-long: vectors-long
	$(PYTHON) dv/run_tests.py --list dv/tests_long.list --build $(BUILD)/tests-long --no-pytest \
	  $(TESTS)

# MUTANT_ROWS runs only the rows named, whether or not their unit joined CI
MUTANT_ROWS ?=

mutants: vectors
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants $(MUTANT_ROWS)

# MUTANT_UNITS names units without rows that a draw takes again, and
# MUTANT_EACH=1 gives each of them one row instead of its share.
# MUTANT_CHANGED=REV gives each named unit one row from its lines changed
# since REV, whether or not it holds rows. MUTANT_KIND=control or data makes
# every named unit draw a line of that kind, and MUTANT_DECISIONS=1 counts
# comparisons, logical operators and conditions as control.
MUTANT_UNITS     ?=
MUTANT_EACH      ?=
MUTANT_CHANGED   ?=
MUTANT_KIND      ?=
MUTANT_DECISIONS ?=

mutants-draw:
	$(PYTHON) dv/mutants/draw.py $(if $(MUTANT_EACH),--each) \
	  $(if $(MUTANT_CHANGED),--changed $(MUTANT_CHANGED)) \
	  $(if $(MUTANT_KIND),--kind $(MUTANT_KIND)) $(if $(MUTANT_DECISIONS),--decisions) \
	  $(MUTANT_UNITS)

# Lines, branches and the test plan's cover points of the last make test. It
# fails below 90 % or on a cover point not reached.
coverage:
	$(PYTHON) dv/coverage.py --build $(BUILD)/tests --out $(BUILD)/coverage

# Model accuracy target, outside CI because it runs for minutes
ACCURACY_JOBS ?= 2

accuracy:
	mkdir -p $(BUILD)/model
	set -o pipefail; $(PYTHON) dv/model/accuracy.py --jobs $(ACCURACY_JOBS) | tee $(BUILD)/model/accuracy.log

# Toggles of the engine's decoding units over the same blocks with early
# termination off and on, at the terminal top of N_MAX = 64, outside CI
TOGGLES := $(BUILD)/toggles

toggles:
	mkdir -p $(TOGGLES)
	$(PYTHON) dv/tests/gen_term_toggles.py --out $(TOGGLES)/vectors
	set -o pipefail; $(PYTHON) dv/toggle_count.py --build $(TOGGLES) --vectors $(TOGGLES)/vectors \
	  et_off et_on | tee $(TOGGLES)/toggles.log

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

# Every proof runs, then any result other than PASS fails the target. Each
# .sby states its own mode and depth and a timeout, which counts as a failure.
# Each task runs in a folder of its own with its own status database. Tasks of
# one proof that shared a database cleared it under each other when they
# started at once, and a passing task then ended with an error.
FORMAL_BUILD  := $(abspath $(BUILD))/formal
FORMAL_PROOFS := $(wildcard formal/*/*.sby)
FORMAL_JOBS   ?= $(NPROC)

# sby was seen to hang after its own timeout had ended a run, so every run
# also stops at an outer limit past the longest timeout of the proofs, and
# fails there.
FORMAL_LIMIT  := 2000

# Every task of a proof file runs on its own, so that the runs below, longest
# first, start before the short ones, which fill the cores at the end.
FORMAL_FIRST  := lat_pack tmem_write_n256 lat_pass enc_path comb_store_write_n256 \
                 tpd_locator_m8 tmem_read_addr_n256 lat_release_ram_reach \
                 lat_release_ram_queue lat_store lat_release_ram_release tmem_read_addr_n128 \
                 tmem_read_data_n32 comb_store_write_n128 comb_store_addr_n256 comb_unit \
                 lat_engine comb_store_data_n32 tpd_locator_m7 tpd_locator_m7_lemma \
                 tmem_write_n128

# Runs too long for CI, made by make formal-long. The field lemma at m = 8
# depends on no logic of the design, only on the field polynomial.
FORMAL_LONG   := tpd_locator_m8_lemma

.PHONY: formal-long

formal-long: FORMAL_BUILD := $(abspath $(BUILD))/formal-long

formal formal-long:
	@rm -rf $(FORMAL_BUILD) && mkdir -p $(FORMAL_BUILD)
	@for proof in $(FORMAL_PROOFS); do \
	  name=$$(basename $$proof .sby); \
	  tasks=$$(cd $$(dirname $$proof) && sby --dumptasks $$name.sby) \
	    || { echo "formal: sby cannot read $$proof"; echo $$name >> $(FORMAL_BUILD)/failed; continue; }; \
	  for task in $${tasks:--}; do \
	    if test $$task = -; then echo "$$name $$proof -"; else echo "$${name}_$$task $$proof $$task"; fi; \
	  done; \
	done > $(FORMAL_BUILD)/runs.every
	@long=$$(test $@ = formal-long && echo 1 || echo 0); \
	awk -v long=$$long -v list="$(FORMAL_LONG)" \
	  'BEGIN { n = split(list, names); for (i = 1; i <= n; i++) slow[names[i]] = 1 } \
	   (($$1 in slow) ? 1 : 0) == long' $(FORMAL_BUILD)/runs.every > $(FORMAL_BUILD)/runs.all
	@for run in $(FORMAL_FIRST); do grep "^$$run " $(FORMAL_BUILD)/runs.all; done \
	  > $(FORMAL_BUILD)/runs || true
	@grep -v -x -F -f $(FORMAL_BUILD)/runs $(FORMAL_BUILD)/runs.all >> $(FORMAL_BUILD)/runs || true
	@echo "formal: $$(wc -l < $(FORMAL_BUILD)/runs) runs, $(FORMAL_JOBS) at a time"
	@xargs -P $(FORMAL_JOBS) -L 1 sh -c '\
	  run=$$1; name=$$(basename $$2 .sby); task=$${3#-}; echo "formal: $$run"; \
	  cd $$(dirname $$2) && timeout -k 30 $(FORMAL_LIMIT) sby -f -d $(FORMAL_BUILD)/$$run $$name.sby $$task \
	    > $(FORMAL_BUILD)/$$run.log 2>&1 || echo $$run >> $(FORMAL_BUILD)/failed' formal \
	  < $(FORMAL_BUILD)/runs
	@fail=0; \
	test ! -e $(FORMAL_BUILD)/failed || { echo "  sby failed on: $$(cat $(FORMAL_BUILD)/failed)"; fail=1; }; \
	for run in $(FORMAL_BUILD)/*/; do \
	  run=$${run%/}; \
	  test -e $$run/config.sby || continue; \
	  status=$$(cut -d' ' -f1 $$run/status 2>/dev/null || echo ERROR); \
	  mode=$$(sed -n 's/^mode *//p' $$run/config.sby); \
	  depth=$$(sed -n 's/^depth *//p' $$run/config.sby); \
	  engine=$$(sed -n '/^\[engines\]/{n;p}' $$run/config.sby); \
	  seconds=$$(cut -d' ' -f3 $$run/status 2>/dev/null); \
	  printf '  %-22s %-8s %-6s depth %-10s %-14s %ss\n' $$(basename $$run) $$status $$mode \
	    "$${depth:-unbounded}" "$$engine" "$${seconds:-?}"; \
	  test "$$status" = PASS || fail=1; \
	done; \
	test $$fail = 0 || { echo "formal: FAIL"; false; }

# -----------------------------------------------------------------------------
# Release
# -----------------------------------------------------------------------------

include syn/pz_link.mk

SYNTH_FILES := $(LINK_FILES)

synth:
	$(SYNTH_RUN)

include syn/pz_term.mk

synth-term:
	$(SYNTH_RUN)

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# Each unit is synthesized, laid out and checked against its RTL on its own,
# so that make -j2 runs two at once. A unit that stops part way leaves its
# reports missing, and the table then fails.
PNR_CONFIG     := syn/pnr/config.mk
PNR_TABLE_ONLY := 1
include $(PNR_CONFIG)

PNR_DIR    := $(abspath $(BUILD))/pnr
PNR_RUN    ?= $(PNR_UNITS)
PNR_N_MAX   = $(patsubst N_MAX=%,%,$(filter N_MAX=%,$(PARAMS_$(1))))

pnr:
	-$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_RUN)) gatelevel
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) $(foreach u,$(PNR_RUN),$(u):$(call PNR_N_MAX,$(u)))
	@grep -q "^PASS term_top checks=" $(GATE_DIR)/sim.log \
	  || { echo "pnr: FAIL, gate-level test $(GATE_CASE)"; false; }
	@echo "pnr: gate-level test $(GATE_CASE) passes"

# The unit targets stay off .PHONY, which would keep the pattern rule from
# matching them.
pnr-%: SYNTH_TOP     = $(TOP_$*)
pnr-%: SYNTH_PARAMS  = $(PARAMS_$*)
pnr-%: SYNTH_SDC     = syn/pnr/pz_pnr.sdc
pnr-%: SYNTH_DIR     = $(PNR_DIR)/$*/syn
pnr-%: SYNTH_STAGES  = $(PNR_DIR)/$*/syn/stages
pnr-%: SYNTH_THREADS = 2
pnr-%: SYNTH_FILES   = $(if $(filter term_seq,$*),$(TERM_FILES),$(LINK_FILES))

pnr-%:
	@test -n "$(TOP_$*)" || { echo "pnr: unknown unit $*"; false; }
	rm -rf $(PNR_DIR)/$*
	$(SYNTH_RUN)
	@date +%s > $(PNR_DIR)/$*/layout.start
	$(call LAYOUT_RUN,$(PNR_CONFIG),$*,$(PNR_DIR)/$*) > $(PNR_DIR)/$*/layout.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$*/layout.log; false; }
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/layout.start) )) > $(PNR_DIR)/$*/layout.seconds
	$(call EQUIV_RUN,$(TOP_$*),$(PARAMS_$*),$(SYNTH_FILES),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/eq,$(SYNTH_STAGES))
	@echo "pnr: $* equivalence exit $$(cat $(PNR_DIR)/$*/eq/exit)"

# Gate level. The terminal top is the smaller build at full size, and its
# reset case, with traffic before and after a reset, runs in minutes. Its
# testbench checks that every control output is known from reset release on.
GATE_DIR   := $(PNR_DIR)/gate
GATE_CASE  := reset
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gatelevel: SYNTH_TOP   = pz_term_top
gatelevel: SYNTH_FILES = $(TERM_FILES)
gatelevel: SYNTH_DIR   = $(GATE_DIR)/syn

gatelevel:
	rm -rf $(GATE_DIR)
	$(SYNTH_RUN)
	$(PYTHON) dv/tests/gen_term.py --out $(VECTORS)/term $(GATE_CASE)
	printf '%s\n' "+define+PZ_GATE_LEVEL" "-f rtl/sim_models.f" $(GATE_CELLS) \
	  $(GATE_DIR)/syn/pz_term_top.v rtl/pz_pkg.sv dv/tb/term_top/tb_term_top.sv > $(GATE_DIR)/files.f
	set -o pipefail; $(call GATE_SIM,$(GATE_DIR)/files.f,tb_term_top,20,+vectors=$(VECTORS)/term/$(GATE_CASE)) \
	  2>&1 | tee $(GATE_DIR)/sim.log

# Planted fault for the gate-level check, a deliberate test bug in a copy of
# the netlist. One flop behind GATE_FAULT_PORT loses its reset, and the
# target passes only if the reset case then fails on an unknown output.
GATE_FAULT_DIR  := $(PNR_DIR)/gate-fault
GATE_FAULT_PORT ?= m_axis_tvalid

gate-fault:
	test -s $(GATE_DIR)/syn/pz_term_top.v || $(MAKE) --no-print-directory gatelevel
	rm -rf $(GATE_FAULT_DIR) && mkdir -p $(GATE_FAULT_DIR)
	$(PYTHON) dv/tests/gen_term.py --out $(VECTORS)/term $(GATE_CASE)
	$(PYTHON) dv/gate/plant_reset.py --port $(GATE_FAULT_PORT) $(GATE_DIR)/syn/pz_term_top.v \
	  $(GATE_FAULT_DIR)/pz_term_top.v | tee $(GATE_FAULT_DIR)/plant.log
	sed 's#$(GATE_DIR)/syn/pz_term_top.v#$(GATE_FAULT_DIR)/pz_term_top.v#' $(GATE_DIR)/files.f \
	  > $(GATE_FAULT_DIR)/files.f
	$(call GATE_SIM,$(GATE_FAULT_DIR)/files.f,tb_term_top,20,+vectors=$(VECTORS)/term/$(GATE_CASE)) \
	  > $(GATE_FAULT_DIR)/sim.log 2>&1; echo $$? > $(GATE_FAULT_DIR)/exit
	@grep -m 1 'ERROR: tb_term_top' $(GATE_FAULT_DIR)/sim.log | sed 's/^/  /' || true
	@grep -m 1 'a_outputs_known' $(GATE_FAULT_DIR)/sim.log | sed 's/^ */  /' || true
	@if test "$$(cat $(GATE_FAULT_DIR)/exit)" != 0 && ! grep -q '^PASS' $(GATE_FAULT_DIR)/sim.log \
	  && grep -q 'a_outputs_known' $(GATE_FAULT_DIR)/sim.log; then \
	  echo "gate-fault: the reset check fails on the planted fault, as it must"; \
	else \
	  echo "gate-fault: FAIL, the reset check missed the planted fault"; false; \
	fi

clean:
	rm -rf $(BUILD)/tests $(BUILD)/tests-long $(BUILD)/mutants $(VECTORS)
