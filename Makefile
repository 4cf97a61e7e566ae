# shipped builds, each a file list and its top modules
BUILDS := top
top_FILES := -f rtl/bt_top.f
top_TOPS := bt_top

JOBS ?= 2
MUTANT_JOBS ?= 4
WAIVERS := rtl/lint_waivers.vlt
export PYTHONPATH := $(CURDIR)/dv$(if $(PYTHONPATH),:$(PYTHONPATH))

define newline


endef

include tools/tools.mk
-include tools/sim2.mk
include tools/synth.mk
include tools/equiv.mk
include tools/gate.mk

.PHONY: lint test perf elab model accuracy coverage formal mutants synth pnr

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

lint:
	$(foreach build,$(BUILDS),$(call lint_build,$(build))$(newline))

test:
	python3 -m pytest -q -n $(JOBS) --dist loadfile dv

# long top-level runs (largest blocks, throughput), left out of test
perf:
	BT_PERF=1 python3 -m pytest -q -s dv/top

elab:
	$(foreach build,$(BUILDS),$(call check_build,$(build))$(newline)$(call synth_lint,$($(build)_FILES),$($(build)_TOPS))$(newline))

model:
	@test -f model/Makefile || { echo "model: model/Makefile is missing"; exit 1; }
	$(MAKE) -C model

mutants:
	python3 dv/mutants/mutants.py run --jobs $(MUTANT_JOBS)

accuracy:
	python3 dv/accuracy/accuracy.py

# every unit synthesized with its macros and timed at both corners
synth: synth-units

# every unit that is laid out whole
pnr: pnr-units

formal:
	$(MAKE) -C formal -j2

coverage:
	@echo "$@: not built yet"; exit 1
