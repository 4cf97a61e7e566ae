# equivalence of each unit's netlist with its RTL, macros compared at their pins
EQUIV_TOOL ?= eqcheck
EQUIV_OUT ?= build/equiv
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 3600
EQUIV_UNITS ?= $(SYNTH_UNITS)
EQUIV_ROUTED_UNITS ?= $(PNR_UNITS)
EQUIV_NETLIST ?= synth
# units whose netlist holds state codes of its own, so that the two agree only from reset;
# bt_dec ended undecided from power-up with 1,467 registers without a partner while its
# context read could pass the end, and it and bt_core are proved from power-up since
EQUIV_RESET_UNITS ?= harq rrec
# what registers that the reset leaves unset may power up as, in a job from reset; empty for
# the checker's own rule
EQUIV_UNSET ?=
# Units whose reference holds an x where the RTL reads past the end of an array (an x line in
# ref/findings.txt), which the netlist may fill with any value. Their job gives golden_x:
# dont_care, as gatesyn's guide to the reference asks for such findings. Under golden_x: free
# bt_harq ended undecided on the register behind that read. bt_chk, bt_load, bt_dec and
# bt_core run under golden_x: free, since every read of theirs stays inside its array.
EQUIV_X_UNITS ?= harq rrec
# memory after which the checker stops with no answer; empty for none
EQUIV_RSS_GB ?=
# 0 takes the guide's synthesis that a run left in the unit's folder, as for a second job
EQUIV_SYNTH ?= 1
equiv_dir = $(EQUIV_OUT)/$(EQUIV_UNIT)$(if $(filter routed,$(EQUIV_NETLIST)),_routed)
equiv_routed = $(PNR_OUT)/$(EQUIV_UNIT)/results/asap7/bt_$(EQUIV_UNIT)/base/6_final.v
equiv_candidate = $(if $(filter routed,$(EQUIV_NETLIST)),net/$(equiv_top)_routed.v,syn/$(equiv_top).v)
equiv_top = $($(EQUIV_UNIT)_TOP)
equiv_libs = $(SYNTH_WC_LIBS) $(SYNTH_MACRO_LIBS)
equiv_empty :=
equiv_space := $(equiv_empty) $(equiv_empty)
equiv_comma := ,

.PHONY: equiv equiv-routed equiv-run

# The netlist is synthesized again with its inner stages, which guide the search. The same
# inputs give the same netlist, and the run compares it with that of make synth where one exists.
# With EQUIV_NETLIST=routed the routed netlist of make pnr is checked instead, with the same
# guide. The checker refuses inputs in its working folder, so they lie in folders below it.
equiv-run:
	@test -n "$(equiv_top)" || { echo "equiv-run: no unit $(EQUIV_UNIT)"; exit 1; }
	@test "$(EQUIV_NETLIST)" != routed || test -f $(equiv_routed) || { echo "equiv-run: $(equiv_routed) is missing"; exit 1; }
	@command -v $(EQUIV_TOOL) >/dev/null || { echo "equiv-run: $(EQUIV_TOOL) is not installed"; exit 1; }
	@test "$(SYNTH_RAMS)" = macros || { echo "equiv-run: the check needs SYNTH_RAMS=macros"; exit 1; }
	@if [ "$(EQUIV_SYNTH)" = 0 ]; then \
	  rm -rf $(equiv_dir)/ref $(equiv_dir)/net $(equiv_dir)/eqcheck.work.* $(equiv_dir)/*.log $(equiv_dir)/*.json \
	    $(equiv_dir)/result.txt; \
	else rm -rf $(equiv_dir); fi
	@mkdir -p $(equiv_dir)/ref $(equiv_dir)/net
	@test "$(EQUIV_SYNTH)" = 0 || $(synth_make) synth-run SYNTH_OUT=$(equiv_dir) SYNTH_NAME=syn SYNTH_TOP=$(equiv_top) \
	  SYNTH_FILES="$(or $($(EQUIV_UNIT)_COMMON),$(SYNTH_COMMON)) $($(EQUIV_UNIT)_FILES)" SYNTH_STAGES=$(abspath $(equiv_dir))/syn/stages \
	  SYNTH_PIN_TREES=$(or $($(EQUIV_UNIT)_PIN_TREES),$(SYNTH_PIN_TREES)) || test -f $(equiv_dir)/syn/$(equiv_top).v
	@test -d $(equiv_dir)/syn/stages || { echo "equiv-run: no guide in $(equiv_dir)/syn/stages"; exit 1; }
	@test -f $(equiv_dir)/syn/$(equiv_top).v || { echo "equiv-run: no netlist of $(equiv_top)"; exit 1; }
	@if [ -f $(SYNTH_OUT)/$(EQUIV_UNIT)/$(equiv_top).v ]; then \
	  if cmp -s $(SYNTH_OUT)/$(EQUIV_UNIT)/$(equiv_top).v $(equiv_dir)/syn/$(equiv_top).v; then \
	    echo "equiv-run: the netlist is that of $(SYNTH_OUT)/$(EQUIV_UNIT)"; \
	  else echo "equiv-run: the netlist differs from that of $(SYNTH_OUT)/$(EQUIV_UNIT)"; fi; fi
	@test "$(EQUIV_NETLIST)" != routed || cp $(equiv_routed) $(equiv_dir)/$(equiv_candidate)
	@$(SYNTH_TOOL) ref --top $(equiv_top) $(addprefix --lib ,$(equiv_libs)) --ignore-assertions \
	  --findings $(equiv_dir)/ref/findings.txt -o $(equiv_dir)/ref/ref.v $$(cat $(equiv_dir)/syn/files.lst) \
	  > $(equiv_dir)/ref/ref.log 2>&1 \
	  || { tail -20 $(equiv_dir)/ref/ref.log; echo "equiv-run: the reference of $(equiv_top) failed"; exit 1; }
	@if grep -q -E '^(stop|undriven|z|full_case|parallel_case|latch|async) ' $(equiv_dir)/ref/findings.txt; then \
	  grep -E '^(stop|undriven|z|full_case|parallel_case|latch|async) ' $(equiv_dir)/ref/findings.txt | head; \
	  echo "equiv-run: the reference of $(equiv_top) has findings that the job does not cover"; exit 1; fi
	@if grep -q '^x ' $(equiv_dir)/ref/findings.txt && [ -z "$(filter $(EQUIV_UNIT),$(EQUIV_X_UNITS))" ]; then \
	  echo "equiv-run: the findings of $(equiv_top) name x, and the job keeps golden_x: free"; fi
	@{ echo "input_paths:"; \
	  echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"; \
	  echo "  - ['$(equiv_candidate)', 'ref/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(equiv_top)'"; \
	  echo "verilog_design2_top: '$(equiv_top)'"; \
	  echo "liberty_files: [$(subst $(equiv_space),$(equiv_comma) ,$(foreach lib,$(abspath $(equiv_libs)),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(if $(filter $(EQUIV_UNIT),$(EQUIV_X_UNITS)),dont_care,free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  $(if $(filter $(EQUIV_UNIT),$(EQUIV_RESET_UNITS)),echo "reset: {i_rst_n: 0}"; echo "reset_cycles: 2";) \
	  $(if $(and $(EQUIV_UNSET),$(filter $(EQUIV_UNIT),$(EQUIV_RESET_UNITS))),echo "unset_registers: $(EQUIV_UNSET)";) \
	  echo "hints: ['syn/stages']"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  $(if $(EQUIV_RSS_GB),echo "budget_rss_gb: $(EQUIV_RSS_GB)";) \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(equiv_dir)/job.yaml
	@echo "equiv-run: $(equiv_candidate) of $(equiv_top) in $(equiv_dir)"
	@rc=0; cd $(equiv_dir) && $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || rc=$$?; \
	verdict=$$(grep -h -o 'Verdict: .*' run.log | tail -1); \
	echo "$(EQUIV_UNIT) $(EQUIV_NETLIST) exit $$rc $${verdict:-no verdict}" > result.txt; cat result.txt; \
	test $$rc -eq 0

# every unit in turn; only exit 0 passes, and any other result fails the target
equiv:
	@failed=""; for unit in $(EQUIV_UNITS); do \
	  $(synth_make) equiv-run EQUIV_UNIT=$$unit || failed="$$failed $$unit"; done; \
	for unit in $(EQUIV_UNITS); do \
	  cat $(EQUIV_OUT)/$$unit/result.txt 2>/dev/null || echo "$$unit not run to a verdict"; done; \
	test -z "$$failed" || { echo "equiv: not proved:$$failed"; exit 1; }

# the routed netlist of every unit that is laid out
equiv-routed:
	@failed=""; for unit in $(EQUIV_ROUTED_UNITS); do \
	  $(synth_make) equiv-run EQUIV_NETLIST=routed EQUIV_UNIT=$$unit || failed="$$failed $$unit"; done; \
	for unit in $(EQUIV_ROUTED_UNITS); do \
	  cat $(EQUIV_OUT)/$${unit}_routed/result.txt 2>/dev/null || echo "$$unit routed not run to a verdict"; done; \
	test -z "$$failed" || { echo "equiv-routed: not proved:$$failed"; exit 1; }
