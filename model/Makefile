MODELS := harq_msg harq_pipe
BUILD ?= $(CURDIR)/../build/harq/model
RUMUR ?= rumur
RUMUR_FLAGS := --threads 2 --pack-state off --deadlock-detection off
CC := cc
CFLAGS := -O2 -mcx16
TIME_LIMIT := 300

.PHONY: all mutants clean $(MODELS)

all: $(MODELS)

$(BUILD):
	mkdir -p $@

# a verifier exits non-zero on an error, a deadlock or a cover that was not hit
$(MODELS): %: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) $< --output $(BUILD)/$@.c
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	/usr/bin/time -f "$@: %e s" timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 \
	  || { tail -n 80 $(BUILD)/$@.log; exit 1; }
	grep -A 3 "Status:" $(BUILD)/$@.log

# Each mutant is a copy of a model with one rule broken by a sed script. The
# target fails when the copy is unchanged or when its verifier finds no error.
define run_mutant
	sed $(2) $(1).m > $(BUILD)/mutant_$(3).m; \
	if cmp -s $(1).m $(BUILD)/mutant_$(3).m; then echo "$(3): sed did not apply"; exit 1; fi; \
	$(RUMUR) $(RUMUR_FLAGS) --quiet $(BUILD)/mutant_$(3).m --output $(BUILD)/mutant_$(3).c && \
	$(CC) $(CFLAGS) -o $(BUILD)/mutant_$(3) $(BUILD)/mutant_$(3).c -lpthread || exit 1; \
	if timeout $(TIME_LIMIT) $(BUILD)/mutant_$(3) > $(BUILD)/mutant_$(3).log 2>&1; then \
	  echo "$(3): not caught"; exit 1; fi; \
	grep -q "error(s) found" $(BUILD)/mutant_$(3).log || { echo "$(3): no verdict"; exit 1; }; \
	echo "$(3): caught by" "$$(grep -a -m 1 -A 2 -e 'error trace for' -e 'violated' $(BUILD)/mutant_$(3).log | grep -a -v -e '^$$' -e 'error trace for' | head -n 1)";
endef

mutants: | $(BUILD)
	@$(call run_mutant,harq_msg,-e 's/^      if rof(b) = 0 then decide_first(j); endif;$$//' -e 's/^    blks\[2\*j\]\.ph := B_RS;$$/&\n    decide_first(j);/',gen_at_dispatch)
	@$(call run_mutant,harq_msg,-e 's/^  return head_of(b$(comma) B_RS) & .*/  return head_of(b$(comma) B_RS);/',read_no_wait)
	@$(call run_mutant,harq_msg,-e 's/^    c < b & (read_active(c) | write_active(c)) &/    c < b \& read_active(c) \&/',write_no_order)
	@$(call run_mutant,harq_msg,-e 's/^    owes\[j\] := true;$$/&\n    make_invalid(jobs[j].slot);/',abort_at_once)
	@$(call run_mutant,harq_msg,-e '/^function g_abort_resolve/$(comma)/^end;/s/^    forall r: r_t do .*/    true;/',abort_early)
	@$(call run_mutant,harq_pipe,-e 's/if fwd_v then bm_in\[r\] := fwd_bm\[r\]; else \(.*\) endif;/\1/',no_forward)
	@$(call run_mutant,harq_pipe,-e 's/& !wr_blocked(c) then$$/\& !wr_blocked(c) \& forall e: blk_t do (old_blks[e].ph = P_PEND \& blks[e].pend = K_WRITE) -> old_blks[e].buf >= old_blks[c].buf endforall then/',head_of_line_write)
	@$(call run_mutant,harq_pipe,-e 's/^\( *\(rd_by_wr\|wr_by_rd\|wr_by_wr\)\[stg\]\[c\] := .*\) & !free_\(rd\|wr\)\[c\];/\1;/',alloc_beside_retire)

comma := ,

clean:
	rm -rf $(BUILD)
