# synthesis lint, which refuses latches, combinational loops, and undriven or multiply driven
# nets, also in logic that no output reads (--portable)
SYNTH := gatesyn
SYNTH_LINT_FLAGS := --rules chip --no-latches --portable

# one synthesis lint per top, because the checks on built logic cover the first top only
define synth_lint
	@command -v $(SYNTH) >/dev/null || { echo "elab: $(SYNTH) is not installed"; exit 1; }
	$(foreach top,$(2),$(SYNTH) lint --top $(top) $(SYNTH_LINT_FLAGS) $(1)
	)
endef
