# shipped builds, each a file list and its top modules
BUILDS := top enc
top_FILES := -f rtl/bt_top.f
top_TOPS := bt_top
enc_FILES := -f rtl/bt_enc_top.f
enc_TOPS := bt_enc_top

JOBS ?= $(shell nproc)
# rows judged at once; empty leaves it to the script, which counts the cores and memory
MUTANT_JOBS ?=
WAIVERS := rtl/lint_waivers.vlt
export PYTHONPATH := $(CURDIR)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))

# every Verilator build compiles the same runtime, which a compiler cache serves after the first
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)

define newline


endef

include tools/tools.mk
-include tools/sim2.mk
include tools/synth.mk
include tools/equiv.mk
include tools/gate.mk

.PHONY: lint test perf regress elab model accuracy coverage formal test-sim2-checkers mutants synth pnr

# a build must name its files and tops, and every file it names must exist
define check_build
	@test -n "$($(1)_FILES)" && test -n "$($(1)_TOPS)" || { echo "build $(1) has no files or tops"; exit 1; }
	@for file in $(filter-out -f,$($(1)_FILES)) $(WAIVERS); do \
	  test -f $$file || { echo "build $(1): $$file is missing"; exit 1; }; done
endef

define lint_build
	$(call check_build,$(1))
	$(foreach top,$($(1)_TOPS),verilator --lint-only -Wall --quiet $(WAIVERS) $($(1)_FILES) --top-module $(top)
	)slang --quiet -Wextra -Werror $(addprefix --top ,$($(1)_TOPS)) $($(1)_FILES)
endef

# every SystemVerilog file opens with implicit nets turned off, so a misspelt connection fails
lint:
	@missing=$$(find rtl dv formal -name '*.sv' | xargs grep -L '^`default_nettype none'); \
	  test -z "$$missing" || { echo "implicit nets allowed in: $$missing"; exit 1; }
	$(foreach build,$(BUILDS),$(call lint_build,$(build))$(newline))

# tests go out one or two at a time, longest first (dv/conftest.py), so the long ones spread over the workers
PYTEST_SPREAD = -n $(JOBS) --dist load --maxschedchunk 1

# every model is built with coverage, and each simulation writes its data for make coverage
COVERAGE_PLUGIN = PYTHONPATH=$(CURDIR)/dv/coverage:$(PYTHONPATH) BT_COVERAGE_DIR=$(CURDIR)/build/coverage

test:
	$(COVERAGE_PLUGIN) python3 -m pytest -q -p coverage_plugin $(PYTEST_SPREAD) --durations 30 --junitxml build/test.xml dv

# the tests marked perf: long top-level runs and the long counts of shortened unit cases
perf:
	BT_PERF=1 python3 -m pytest -q -rA $(PYTEST_SPREAD) --durations 30 --junitxml build/perf.xml dv

# the two random top-level tests over seeds 1 to SEEDS, one log per seed; the seeds run side by
# side on two workers each and share one model, whose build the first of them holds a lock for
SEEDS ?= 20
regress_seed = BT_SEED=$(1) python3 -m pytest -q -rA -n 2 -p no:cacheprovider dv/top \
  -k "test_random_jobs or test_random_mixed" > build/regress/seed_$(1).log 2>&1
regress:
	@mkdir -p build/regress
	@seq 1 $(SEEDS) | xargs -P $$(( ($(JOBS) + 1) / 2 )) -n 1 sh -c '$(call regress_seed,$$0) || true'
	@failed=0; for seed in $$(seq 1 $(SEEDS)); do \
	  result=$$(grep -E '^(PASSED|FAILED|XFAIL|XPASS|ERROR) ' build/regress/seed_$$seed.log | tr '\n' ' '); \
	  used=$$(grep -cE "random seed $$seed\$$" build/regress/seed_$$seed.log); \
	  echo "seed $$seed: $${result:-no result} ($$used of 2 tests ran with it)"; \
	  echo "$$result" | grep -q 'PASSED.*PASSED' && ! echo "$$result" | grep -qE 'FAILED|ERROR' \
	    && [ "$$used" = 2 ] || failed=1; \
	done; exit $$failed

elab:
	$(foreach build,$(BUILDS),$(call check_build,$(build))$(newline)$(call synth_lint,$($(build)_FILES),$($(build)_TOPS))$(newline))

model:
	@test -f model/Makefile || { echo "model: model/Makefile is missing"; exit 1; }
	$(MAKE) -C model

mutants:
	python3 dv/mutants/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

accuracy:
	python3 dv/accuracy/accuracy.py

# every unit synthesized with its macros and timed at both corners
synth: synth-units

# every unit that is laid out whole
pnr: pnr-units

formal:
	$(MAKE) -C formal -j$(JOBS)

# CI's share of the second simulator: top-level tests of both blocks with the proofs' checkers
# bound in; every top-level test on it runs before a release (make test-sim2)
test-sim2-checkers:
	$(MAKE) -C formal -j2 sim-second sim-second-enc SECOND_JOBS=$(JOBS)

# the data of the last make test, which must have run on the same sources
coverage:
	python3 dv/coverage/run.py
