# gate-level runs on synthesized netlists, with the PDK's cell models and the team's macro models
GATE_SIM ?= poppy
GATE_OUT ?= build/gate
GATE_UNIT ?= chk
GATE_TESTS ?= test_smoke
GATE_RESET_UNITS ?= $(SYNTH_UNITS)
# Units whose netlist stands in the first instance only, the others staying RTL. The bt_core
# netlist is built for CORE_ID 0 and has no parameter, so poppy refuses it in the other cores,
# and the whole top's netlist did not fit in 7 GiB.
GATE_FIRST_UNITS ?= core
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gate_cells = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
gate_macros = $(sort $(wildcard rtl/macros/*.sv))
gate_netlist = $(SYNTH_OUT)/$(GATE_UNIT)/bt_$(GATE_UNIT).v
gate_dir = $(GATE_OUT)/$(GATE_UNIT)
gate_first = $(filter $(GATE_UNIT),$(GATE_FIRST_UNITS))
gate_top_source = rtl/top/bt_top.sv

.PHONY: gate gate-smoke gate-replay gate-files gate-reset gate-reset-run gate-netlist

gate: gate-reset gate-smoke

gate-netlist:
	@test "$(SYNTH_RAMS)" = macros || { echo "gate: the netlist must hold its macros (SYNTH_RAMS=macros)"; exit 1; }
	@test -f $(gate_netlist) || $(synth_make) $(if $(filter top,$(GATE_UNIT)),synth-top,synth-$(GATE_UNIT)) \
	  || test -f $(gate_netlist)
	@test -f $(gate_netlist) || { echo "gate: $(gate_netlist) is missing"; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }

# The top-level tests on the RTL top with the unit's netlist in place of its RTL, in every
# instance of it (four for a unit of bt_core) or in the first only (GATE_FIRST_UNITS), or on the
# netlist of the whole top (GATE_UNIT=top). The cell models run without their timing, so
# registers start unknown.
gate-files: gate-netlist
	@mkdir -p $(gate_dir)
	@test -z "$(gate_first)" || python3 tools/gate_one.py --netlist $(gate_netlist) --module bt_$(GATE_UNIT) \
	  --top-source $(gate_top_source) --out $(gate_dir)/first
	@{ echo "-nospecify"; \
	  for file in $(gate_cells); do echo "$$file"; done; \
	  if [ "$(GATE_UNIT)" = top ]; then \
	    grep -E '^rtl/pkg/' rtl/bt_top.f; \
	  elif [ -n "$(gate_first)" ]; then \
	    grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' rtl/bt_top.f \
	      | sed 's|^$(gate_top_source)$$|$(gate_dir)/first/bt_top.sv|'; \
	  else \
	    grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' rtl/bt_top.f | grep -v -E '(^|/)bt_$(GATE_UNIT)\.sv$$'; \
	    grep -E '^rtl/common/bt_ram_macro_' rtl/common/common.f; \
	  fi; \
	  for file in $(gate_macros); do echo "$$file"; done; \
	  echo "$(if $(gate_first),$(gate_dir)/first/bt_$(GATE_UNIT)_gates.v,$(gate_netlist))"; } \
	  | awk '!seen[$$0]++' > $(gate_dir)/files.f
	@grep -q -x '$(if $(gate_first),$(gate_dir)/first/bt_top.sv,.*)' $(gate_dir)/files.f \
	  || { echo "gate: $(gate_top_source) is not in rtl/bt_top.f"; exit 1; }

gate-smoke: gate-files
	@command -v $(GATE_SIM) >/dev/null || { echo "gate: $(GATE_SIM) is not installed"; exit 1; }
	@rm -rf $(gate_dir)/tests && mkdir -p $(gate_dir)/tests
	@echo "gate-smoke: $(GATE_TESTS) with bt_$(GATE_UNIT) as gates in $(if $(gate_first),its first instance,every instance) in $(gate_dir)"
	@tools/cocotb_sim.sh -f $(gate_dir)/files.f -s dv/top/tb_top.sv -t tb_top -m top_tests -o $(gate_dir)/tests \
	  -p $(CURDIR)/dv:$(CURDIR)/dv/top $(GATE_TESTS)

# Each test runs on the RTL top with a recorder bound into the bench, which writes every port
# just before each rising edge. The gate-level design then replays the recorded inputs without
# the cocotb interface, whose cost in the simulator grows with the cells, and every output bit
# that the RTL knew must match. Only the outputs are compared, so the test's own checks are not
# repeated on the gates.
gate-replay: gate-files
	@command -v $(GATE_SIM) >/dev/null || { echo "gate: $(GATE_SIM) is not installed"; exit 1; }
	@failed=""; for test in $(GATE_TESTS); do \
	  out=$(gate_dir)/replay/$$test; rm -rf $$out && mkdir -p $$out; \
	  python3 tools/gate_replay.py recorder --bench dv/top/tb_top.sv --record $$out/record.txt --out $$out \
	    || { failed="$$failed $$test"; continue; }; \
	  tools/cocotb_sim.sh -f rtl/bt_top.f -s dv/top/tb_top.sv -s $$out/tb_top_record.sv -t tb_top -m top_tests \
	    -o $$out/rtl -p $(CURDIR)/dv:$(CURDIR)/dv/top $$test || { failed="$$failed $$test"; continue; }; \
	  echo "gate-replay: $$test with bt_$(GATE_UNIT) as gates in $(if $(gate_first),its first instance,every instance)"; \
	  python3 tools/gate_replay.py replay --bench dv/top/tb_top.sv --record $$out/record.txt \
	    --files $(gate_dir)/files.f --out $$out --simulator $(GATE_SIM) || failed="$$failed $$test"; \
	done; \
	test -z "$$failed" || { echo "gate-replay: failed or not run:$$failed"; exit 1; }

# each netlist from unknown state through reset, inputs held at 0
gate-reset-run: gate-netlist
	@command -v $(GATE_SIM) >/dev/null || { echo "gate: $(GATE_SIM) is not installed"; exit 1; }
	@python3 tools/gate_reset.py --netlist $(gate_netlist) --top bt_$(GATE_UNIT) --out $(gate_dir)/reset \
	  --simulator $(GATE_SIM) $(gate_cells) $(gate_macros)

gate-reset:
	@failed=""; for unit in $(GATE_RESET_UNITS); do \
	  $(synth_make) gate-reset-run GATE_UNIT=$$unit || failed="$$failed $$unit"; done; \
	test -z "$$failed" || { echo "gate-reset: unknown control outputs or no result:$$failed"; exit 1; }
