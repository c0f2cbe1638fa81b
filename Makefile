# Troilite-LL build, lint and verification targets

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
.SECONDARY:
MAKEFLAGS += --output-sync=target

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

# Wall-clock limits in seconds
BENCH_TIMEOUT ?= 2400
VERILATOR_BUILD_TIMEOUT ?= 7200
CHECK_TIMEOUT ?= 600
LINT_TIMEOUT ?= 1800
MUTANT_TIMEOUT ?= 1800

# Shipped builds: the file lists each reads and the tops it is linted and
# elaborated with. Every common cell is a top of its own.
BUILDS := common path csr link core top
LISTS_common := rtl/common.f
TOPS_common = $(basename $(notdir $(wildcard rtl/common/tro_*.v)))
LISTS_path := rtl/common.f rtl/path.f
TOPS_path := tro_rx_adapter tro_pc_encoder tro_hard_decoder
LISTS_csr := rtl/csr.f
TOPS_csr := tro_csr
LISTS_link := rtl/common.f rtl/link.f
TOPS_link := tro_link_rx tro_link_tx tro_replay_buffer
LISTS_core := rtl/common.f rtl/core.f
TOPS_core := tro_esc_queue tro_soft_decoder tro_soft_rx tro_flit_store tro_switch_sched tro_multipath_sched tro_path_manager
LISTS_top := rtl/top.f
TOPS_top := tro_top

# Units whose mutants run in CI, added when the unit's own tests pass
MUTANT_UNITS := tro_common tro_rx_adapter tro_pc_encoder tro_hard_decoder tro_csr tro_flit_store \
  tro_replay_buffer tro_soft_decoder tro_link_rx tro_link_tx tro_multipath_sched tro_switch_sched \
  tro_esc_queue tro_path_manager

# Simulators a bench runs in: the team simulator and Verilator
SIMULATORS := sim verilator

LINT_WAIVERS := scripts/lint_waivers.vlt
MACRO_MODELS := dv/macros
KNOWN_FAILURES := dv/known_failures

include tools/flow.mk

export BUILD PYTHON JOBS BENCH_TIMEOUT CHECK_TIMEOUT MUTANT_TIMEOUT

.PHONY: help check-tools lint test elab model mutants formal formal-deep coverage regress accuracy throughput synth eq gls pnr clean FORCE

help:
	@echo "make lint      Verilator and slang on every shipped build"
	@echo "make test      every bench on its seeds in both simulators (the top's mixed seeds short), the model's tests and the generated files"
	@echo "make elab      synthesis reads every shipped build and checks its structure"
	@echo "make mutants   the mutant table against the catching benches (MUTANT_IDS=\"M22 M23\" runs those rows alone)"
	@echo "make model     Murphi models (outside CI)"
	@echo "make coverage  line and branch coverage and covergroup bins of every bench and seed, from the Verilator runs of make test"
	@echo "make regress   the top bench's random test at full length on the seeds of dv/tb/top_link/regress_seeds (outside CI)"
	@echo "make formal    formal proofs of the common cells, the flit store and the replay buffer"
	@echo "make formal-deep  the deeper bounded proofs, outside CI"
	@echo "make accuracy  soft decoding accuracy on 10,000 blocks (outside CI)"
	@echo "make throughput  the top's throughput over 100,000 cycles (outside CI)"
	@echo "make synth     full-size synthesis and timing"
	@echo "make eq        every synthesized unit proved equal to its RTL (outside CI)"
	@echo "make gls       benches on the synthesized netlists, from X (outside CI)"
	@echo "make pnr       layout of each unit, whole or reduced, and its routed netlist proved (outside CI)"

OPEN_TOOLS := verilator verilator_coverage slang verible-verilog-format $(PYTHON) g++ shuf timeout

check-tools:
	@missing=""; \
	for tool in $(OPEN_TOOLS) $(FLOW_TOOLS); do \
	  command -v $$tool >/dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing" >&2; exit 1; fi; \
	echo "tools: $(OPEN_TOOLS) $(FLOW_TOOLS) found"

# Build and top pairs, as build/top
PAIRS := $(foreach build,$(BUILDS),$(foreach top,$(TOPS_$(build)),$(build)/$(top)))
MISSING_TOPS := $(strip $(foreach build,$(BUILDS),$(if $(TOPS_$(build)),,$(build))))

pair_lists = $(LISTS_$(patsubst %/,%,$(dir $(1))))
pair_top = $(notdir $(1))

# Lint
RTL_SOURCES := $(wildcard rtl/*.vh rtl/*/*.v)
FORMAT_RESULTS := $(foreach file,$(RTL_SOURCES),$(BUILD)/lint/format/$(file))
LINT_RESULTS := $(foreach pair,$(PAIRS),$(BUILD)/lint/$(pair).verilator $(BUILD)/lint/$(pair).slang) $(FORMAT_RESULTS)

lint: $(LINT_RESULTS)
	@$(PYTHON) scripts/summarize --label lint $(if $(MISSING_TOPS),--missing "no tops found for $(MISSING_TOPS)") $(LINT_RESULTS)

$(BUILD)/lint/%.verilator: FORCE
	@$(BUILD_PRIORITY) scripts/check --key lint:$*:verilator --out $@ --timeout $(LINT_TIMEOUT) -- \
	  verilator --lint-only -Wall -Irtl -y $(MACRO_MODELS) $(LINT_WAIVERS) $(addprefix -f ,$(call pair_lists,$*)) --top-module $(call pair_top,$*)

# Every RTL file stays as Verible formats it
$(BUILD)/lint/format/%: FORCE
	@scripts/check --key format:$* --out $@ -- verible-verilog-format --verify $*

$(BUILD)/lint/%.slang: FORCE
	@$(BUILD_PRIORITY) scripts/check --key lint:$*:slang --out $@ --timeout $(LINT_TIMEOUT) -- \
	  slang -Irtl -y $(MACRO_MODELS) --error-limit 0 -Wextra -Werror $(addprefix -f ,$(call pair_lists,$*)) --top $(call pair_top,$*)

# Elaboration in synthesis. The clock-gate wrapper holds its enable in a
# latch by design, which the structural check would refuse, so it is a black
# box there and is not a top of its own.
ELAB_SKIP := tro_clock_gate
ELAB_PAIRS := $(foreach pair,$(PAIRS),$(if $(filter $(ELAB_SKIP),$(notdir $(pair))),,$(pair)))
ELAB_RESULTS := $(foreach pair,$(ELAB_PAIRS),$(BUILD)/elab/$(pair))

elab: $(ELAB_RESULTS)
	@$(PYTHON) scripts/summarize --label elab $(if $(MISSING_TOPS),--missing "no tops found for $(MISSING_TOPS)") $(ELAB_RESULTS)

$(BUILD)/elab/%: FORCE
	@scripts/check --key elab:$* --out $@ -- \
	  $(ELAB_CHECK) $(call pair_top,$*) $@.work $(call pair_lists,$*) --models $(wildcard $(MACRO_MODELS)/*.v)

# Testbenches: a prepare step and a Verilator build per bench, then one run
# per seed and simulator
BENCH_DIRS := $(notdir $(patsubst %/,%,$(wildcard dv/tb/*/)))
BENCHES := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tb/*/bench.f))))
bench_seeds = $(shell cat dv/tb/$(1)/seeds 2>/dev/null)
# Plusargs that every make test run of a bench gets, from its test_plusargs
# file (the top bench's mixed seeds run short there, and long in make regress)
bench_plusargs = $(strip $(shell cat dv/tb/$(1)/test_plusargs 2>/dev/null))
TEST_PROBLEMS := $(if $(BENCHES),,--missing "no testbench in dv/tb") \
  $(foreach bench,$(filter-out $(BENCHES),$(BENCH_DIRS)),--missing "dv/tb/$(bench) has no bench.f") \
  $(foreach bench,$(BENCHES),$(if $(call bench_seeds,$(bench)),,--missing "dv/tb/$(bench) has no seeds"))
RUN_RESULTS := $(foreach bench,$(BENCHES),$(foreach seed,$(call bench_seeds,$(bench)),$(foreach simulator,$(SIMULATORS),$(BUILD)/test/$(bench)/$(simulator)/$(seed))))
VERILATOR_RUN_RESULTS := $(foreach bench,$(BENCHES),$(foreach seed,$(call bench_seeds,$(bench)),$(BUILD)/test/$(bench)/verilator/$(seed)))
MODEL_TEST_RESULT := $(BUILD)/test/model_tests
GENERATED_RESULTS := $(BUILD)/test/generated/soft_patterns

# The large benches' Verilator builds come first, because most runs of
# make test wait for them
LARGE_BENCHES := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/tb/*/verilator_options))))
FIRST_BUILDS := $(foreach bench,$(filter $(BENCHES),$(LARGE_BENCHES)),$(BUILD)/test/$(bench)/verilator/build)

test: $(FIRST_BUILDS) $(RUN_RESULTS) $(MODEL_TEST_RESULT) $(GENERATED_RESULTS)
	@$(PYTHON) scripts/summarize --label test --known $(KNOWN_FAILURES) $(TEST_PROBLEMS) $(RUN_RESULTS) $(MODEL_TEST_RESULT) $(GENERATED_RESULTS)

# Generated files are made again in the build folder and must equal the
# committed copies byte for byte
$(BUILD)/test/generated/soft_patterns: FORCE
	@scripts/check --key generated:soft_patterns --out $@ -- \
	  scripts/check_generated dv/tests/cases/soft_patterns.py $@.files dv/tests/cases

$(BUILD)/test/%/prepare: FORCE
	@scripts/check --key prepare:$* --out $@ -- scripts/run_bench prepare $* $(BUILD)/test/$*

# Verilator test builds count line and branch coverage, so the runs leave the
# data that make coverage merges
# CI starts make at a low priority and gives these builds and the lint runs
# theirs back, because the top bench's build needs every core it can get and
# every Verilator run of the bench waits for it, and the top's lint is nearly
# as long and runs on one core
BUILD_PRIORITY ?=
$(BUILD)/test/%/verilator/build: $(BUILD)/test/%/prepare
	@VERILATOR_COVERAGE=1 $(BUILD_PRIORITY) scripts/check --key build:$*:verilator --out $@ --timeout $(VERILATOR_BUILD_TIMEOUT) -- \
	  scripts/run_bench build $* $(BUILD)/test/$*

# A run waits for its bench's prepare step, and in Verilator for its build
run_bench = $(word 1,$(subst /, ,$(1)))
run_simulator = $(word 2,$(subst /, ,$(1)))
run_seed = $(word 3,$(subst /, ,$(1)))
run_needs = $(BUILD)/test/$(call run_bench,$(1))/$(if $(filter verilator,$(call run_simulator,$(1))),verilator/build,prepare)

.SECONDEXPANSION:
$(BUILD)/test/%: $$(call run_needs,$$*) FORCE
	@RUN_PLUSARGS='$(strip $(call bench_plusargs,$(call run_bench,$*)) $(RUN_PLUSARGS))' \
	  scripts/check --key $(call run_bench,$*):$(call run_seed,$*):$(call run_simulator,$*) --out $@ --timeout $(BENCH_TIMEOUT) -- \
	  scripts/run_bench run $(call run_bench,$*) $(call run_simulator,$*) $(call run_seed,$*) $(BUILD)/test/$(call run_bench,$*)

$(MODEL_TEST_RESULT): FORCE
	@scripts/run_model_tests $@

# The throughput target over 100,000 cycles, the top bench's throughput test
# with a longer window (outside CI), in the simulator or, with
# THROUGHPUT_SIMULATOR=verilator, in Verilator
THROUGHPUT_TIMEOUT ?= 10800
THROUGHPUT_SIMULATOR ?= sim
throughput: $(BUILD)/test/top_link/$(if $(filter verilator,$(THROUGHPUT_SIMULATOR)),verilator/build,prepare)
	@RUN_PLUSARGS=+throughput_cycles=100000 scripts/check --key throughput --out $(BUILD)/throughput/result \
	  --timeout $(THROUGHPUT_TIMEOUT) -- scripts/run_bench run top_link $(THROUGHPUT_SIMULATOR) 12 $(BUILD)/test/top_link
	@grep -h 'throughput' $(BUILD)/throughput/result.log | grep -v '^tb_top_link: seed' || true

# Mutants, all rows of the enabled units, or those of MUTANT_IDS alone
MUTANT_IDS ?=
mutants:
	@scripts/mutants_run --table dv/mutants/mutants.tsv --known dv/mutants/survivors --units "$(MUTANT_UNITS)" \
	  $(if $(MUTANT_IDS),--ids "$(MUTANT_IDS)")

# Formal proofs, one .sby file per unit in formal/, each with its tasks in
# the list below and a cover task that shows the properties can be reached.
# A proof that does not close unbounded runs bounded tasks, whose depth its
# .sby states. make formal runs the CI set on FORMAL_JOBS cores. A task too
# slow for CI runs in make formal-deep: the deeper bounded tasks, and the
# replay buffer's cover task, which needs over 40 minutes.
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TASKS := prove cover
FORMAL_TASKS_tro_flit_store := bounded prove cover write write_cover
FORMAL_TASKS_tro_replay_buffer := bounded
FORMAL_DEEP := tro_flit_store:deep tro_replay_buffer:deep tro_replay_buffer:cover
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 2400
FORMAL_DEEP_TIMEOUT ?= 5400
formal_tasks = $(or $(FORMAL_TASKS_$(1)),$(FORMAL_TASKS))
FORMAL_ALL := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(call formal_tasks,$(proof)),$(BUILD)/formal/$(proof)/$(task).result))
FORMAL_RESULTS := $(filter %/bounded.result,$(FORMAL_ALL)) $(filter-out %/bounded.result,$(FORMAL_ALL))
FORMAL_DEEP_RESULTS := $(foreach pair,$(FORMAL_DEEP),$(BUILD)/formal-deep/$(subst :,/,$(pair)).result)

formal_proof = $(word 1,$(subst /, ,$(1)))
formal_task = $(word 2,$(subst /, ,$(1)))

formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(FORMAL_RESULTS)
	@$(PYTHON) scripts/summarize --label formal --known $(KNOWN_FAILURES) \
	  $(if $(FORMAL_PROOFS),,--missing "no proof in formal") $(FORMAL_RESULTS)

formal-deep:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(FORMAL_DEEP_RESULTS)
	@$(PYTHON) scripts/summarize --label formal-deep --known $(KNOWN_FAILURES) $(FORMAL_DEEP_RESULTS)

$(BUILD)/formal/%.result: FORCE
	@scripts/check --key formal:$(call formal_proof,$*):$(call formal_task,$*) --out $@ --timeout $(FORMAL_TIMEOUT) -- \
	  sby -f -d $(BUILD)/formal/$* formal/$(call formal_proof,$*).sby $(call formal_task,$*)

$(BUILD)/formal-deep/%.result: FORCE
	@scripts/check --key formal:$(call formal_proof,$*):$(call formal_task,$*) --out $@ --timeout $(FORMAL_DEEP_TIMEOUT) -- \
	  sby -f -d $(BUILD)/formal-deep/$* formal/$(call formal_proof,$*).sby $(call formal_task,$*)

# Line and branch coverage and covergroup bins, from the Verilator runs of make test
COVERAGE_RESULT := $(BUILD)/coverage/result

coverage: $(VERILATOR_RUN_RESULTS)
	@scripts/coverage --out $(BUILD)/coverage --result $(COVERAGE_RESULT) --known $(KNOWN_FAILURES) \
	  $(if $(BENCHES),,--missing "no testbench in dv/tb") $(VERILATOR_RUN_RESULTS)
	@$(PYTHON) scripts/summarize --label coverage --known $(KNOWN_FAILURES) $(COVERAGE_RESULT)

# The top bench's random test on the longer seed list at its full length,
# outside CI. The runs use the builds of make test but keep their results and
# coverage data apart, because make test runs the same seeds short.
REGRESS_SEEDS := $(shell cat dv/tb/top_link/regress_seeds 2>/dev/null)
REGRESS_RESULTS := $(foreach seed,$(REGRESS_SEEDS),$(foreach simulator,$(SIMULATORS),$(BUILD)/regress/top_link/$(simulator)/$(seed)))

regress: $(REGRESS_RESULTS)
	@$(PYTHON) scripts/summarize --label regress --known $(KNOWN_FAILURES) \
	  $(if $(REGRESS_SEEDS),,--missing "no seeds in dv/tb/top_link/regress_seeds") $(REGRESS_RESULTS)

$(BUILD)/regress/%: $$(call run_needs,$$*) FORCE
	@COVERAGE_DIR=$(BUILD)/regress/$(call run_bench,$*)/verilator/coverage \
	  scripts/check --key $(call run_bench,$*):$(call run_seed,$*):$(call run_simulator,$*) --out $@ --timeout $(BENCH_TIMEOUT) -- \
	  scripts/run_bench run $(call run_bench,$*) $(call run_simulator,$*) $(call run_seed,$*) $(BUILD)/test/$(call run_bench,$*)

# Murphi models, outside CI, with each model's rumur options. Each runs to
# exhaustion on one thread, with deadlock detection and its liveness property.
MODELS := $(wildcard model/*.m)
export MODEL_OPTIONS_link_messages := --threads 1 --deadlock-detection stuttering
export MODEL_OPTIONS_link_power := --threads 1 --deadlock-detection stuttering
export MODEL_OPTIONS_replay_pipeline := --threads 1 --deadlock-detection stuttering
export MODEL_OPTIONS_restart_exchange := --threads 1 --deadlock-detection stuttering

model:
	@scripts/run_models $(BUILD)/model $(MODELS)

# Soft decoding accuracy of the fixed-point model against the float model on
# unquantised line values, outside CI because it takes several minutes on
# every core
accuracy:
	@cd dv/model && $(PYTHON) -m tromodel.accuracy --blocks 10000 --seed 3

# Table of the units' summary rows under a header, for synth and eq:
# $(call unit_table,STEP,HEADER,TABLE)
define unit_table
@printf '$(2)\n' >$(3)
@for unit in $(SYN_UNITS); do \
  if [ -s $(BUILD)/$(1)/$$unit/summary.tsv ]; then printf '%s\t' $$unit; cat $(BUILD)/$(1)/$$unit/summary.tsv; \
  else printf '%s\tno result\n' $$unit; fi; \
done >>$(3)
endef

# Synthesis and timing, one run per unit of syn/synth.mk
include syn/synth.mk
SYNTH_TIMEOUT ?= 1800
SYNTH_RESULTS := $(foreach unit,$(SYN_UNITS),$(BUILD)/synth/$(unit).result)
SYNTH_TABLE := $(BUILD)/synth/table.tsv

synth: $(SYNTH_RESULTS)
	$(call unit_table,synth,unit\ttop\tcells\tmacros\tarea_um2\twns_ps\tspeed_spare_ps\treport_wns_ps\treport_tns_ps\tunintended_latches\tbc_hold_wns_ps\tworst_report_path,$(SYNTH_TABLE))
	@awk -F'\t' '{ printf "%-17s %-17s %7s %6s %9s %7s %7s %8s %11s %7s %8s\n", $$1, $$2, $$3, $$4, $$5, $$6, $$7, $$8, $$9, $$10, $$11 }' $(SYNTH_TABLE)
	@$(PYTHON) scripts/summarize --label synth $(SYNTH_RESULTS)

$(BUILD)/synth/%.result: FORCE
	@SYN_INTENDED_LATCHES='$(SYN_LATCHES_$*)' SYN_AIM='$(SYN_AIM_$*)' scripts/check --key synth:$* --out $@ --timeout $(SYNTH_TIMEOUT) -- \
	  $(SYNTH_UNIT) $(SYN_TOP_$*) $(BUILD)/synth/$* $(SYN_LIST_$*) $(SYN_PARAMS_$*)

# Equivalence of every synthesized unit with its RTL, outside CI
EQ_TIMEOUT ?= 1800
EQ_RESULTS := $(foreach unit,$(SYN_UNITS),$(BUILD)/eq/$(unit).result)
EQ_TABLE := $(BUILD)/eq/table.tsv

eq: $(EQ_RESULTS)
	$(call unit_table,eq,unit\ttop\tcells\tresult\texit\tseconds,$(EQ_TABLE))
	@column -t -s "$$(printf '\t')" $(EQ_TABLE)
	@$(PYTHON) scripts/summarize --label eq $(EQ_RESULTS)

$(BUILD)/eq/%.result: FORCE
	@EQ_UNDEFINED_READS='$(EQ_UNDEFINED_READS_$*)' scripts/check --key eq:$* --out $@ --timeout $(EQ_TIMEOUT) -- \
	  $(EQ_UNIT) $(SYN_TOP_$*) $(BUILD)/eq/$* $(SYN_LIST_$*) $(SYN_PARAMS_$*)

# Benches on the synthesized netlists of their units, from X, outside CI.
# Each run first synthesizes the units it needs again, unless syn/gls.mk is
# given a netlist.
include syn/gls.mk
GLS_TIMEOUT ?= 1800
gls_seeds = $(or $(GLS_SEEDS_$(1)),$(call bench_seeds,$(1)))
GLS_RESULTS := $(foreach bench,$(GLS_BENCHES),$(foreach seed,$(call gls_seeds,$(bench)),$(BUILD)/gls/$(bench)/$(seed).result))
gls_bench = $(word 1,$(subst /, ,$(1)))
gls_seed = $(word 2,$(subst /, ,$(1)))
gls_units = $(GLS_UNITS_$(call gls_bench,$(1)))

gls: $(GLS_RESULTS)
	@$(PYTHON) scripts/summarize --label gls --known $(KNOWN_FAILURES) $(GLS_RESULTS)

$(BUILD)/gls/%.result: $$(foreach unit,$$(call gls_units,$$*),$$(call gls_synth,$$(unit))) FORCE
	@scripts/check --key gls:$(call gls_bench,$*):$(call gls_seed,$*) --out $@ \
	  --timeout $(or $(GLS_TIMEOUT_$(call gls_bench,$*)),$(GLS_TIMEOUT)) -- \
	  $(GLS_RUN) --bench $(call gls_bench,$*) --seed $(call gls_seed,$*) --out $(BUILD)/gls/$* \
	  $(addprefix --define ,$(GLS_DEFINES)) \
	  $(foreach unit,$(call gls_units,$*),--netlist $(unit)=$(call gls_netlist,$(unit)) \
	    --known "$(unit)=$(GLS_KNOWN_$(unit))" --fields "$(unit)=$(GLS_FIELDS_$(unit))")

# Layout of each unit of pnr/units.mk, one at a time, and the proof of its
# routed netlist against the RTL (outside CI)
include tools/pnr.mk
include pnr/units.mk
PNR_TIMEOUT ?= 7200
PNR_CORES ?= 2
PNR_RESULTS := $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit).result)
PNR_SKIPPED := $(foreach unit,$(PNR_NOT_LAID_OUT),$(BUILD)/pnr/$(unit).skipped)
PNR_TABLE := $(BUILD)/pnr/table.tsv
export PNR_CONFIG PNR_CORES

pnr:
	-@$(MAKE) --no-print-directory -j1 -k $(PNR_RESULTS) $(PNR_SKIPPED)
	@printf 'unit\tsize\ttop\tsynth_cells\tcells\thold_buffers\tmacros\tarea_um2\tutilization\trouted\tdrc\twc_setup_wns_ps\tbc_setup_wns_ps\twc_hold_wns_ps\tbc_hold_wns_ps\tequivalence\tminutes\tproblems\n' >$(PNR_TABLE)
	@$(foreach unit,$(PNR_UNITS),printf '%s\t%s\t' $(unit) "$(or $(PNR_PARAMS_$(unit)),$(SYN_PARAMS_$(unit)),whole)" >>$(PNR_TABLE); \
	  if [ -s $(BUILD)/pnr/$(unit)/summary.tsv ]; then cat $(BUILD)/pnr/$(unit)/summary.tsv; \
	  else printf 'no result\n'; fi >>$(PNR_TABLE);)
	@$(foreach unit,$(PNR_NOT_LAID_OUT),printf '%s\t-\tnot laid out: %s\n' $(unit) "$(PNR_REASON_$(unit))" >>$(PNR_TABLE);)
	@column -t -s "$$(printf '\t')" $(PNR_TABLE)
	@$(PYTHON) scripts/summarize --label pnr --known $(KNOWN_FAILURES) $(PNR_RESULTS) $(PNR_SKIPPED)

$(BUILD)/pnr/%.result: FORCE
	@PNR_FLOW_OPTIONS='$(PNR_FLOW_OPTIONS_$*)' PNR_UNDEFINED_READS='$(or $(PNR_UNDEFINED_READS_$*),$(EQ_UNDEFINED_READS_$*))' \
	  UNIT_PORT_DELAYS='$(PNR_PORT_DELAYS_$*)' scripts/check --key pnr:$*:layout --out $@ --timeout $(PNR_TIMEOUT) -- \
	  $(PNR_UNIT) $(or $(PNR_TOP_$*),$(SYN_TOP_$*)) $(BUILD)/pnr/$* $(or $(PNR_LIST_$*),$(SYN_LIST_$*)) \
	  $(or $(PNR_PARAMS_$*),$(SYN_PARAMS_$*))

# A unit that is not laid out is recorded as skipped, with its reason
$(BUILD)/pnr/%.skipped: FORCE
	@mkdir -p $(dir $@)
	@printf 'pnr:%s:layout\tskip\tnot laid out: %s\n' $* "$(PNR_REASON_$*)" >$@

clean:
	rm -rf $(BUILD)

FORCE:
