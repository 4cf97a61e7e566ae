# gate-level runs on synthesized netlists, with the PDK's cell models and the team's macro models
GATE_SIM ?= poppy
GATE_OUT ?= build/gate
GATE_UNIT ?= chk
GATE_TESTS ?= test_smoke
GATE_RESET_UNITS ?= $(SYNTH_UNITS)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gate_cells = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
gate_macros = $(sort $(wildcard rtl/macros/*.sv))
gate_netlist = $(SYNTH_OUT)/$(GATE_UNIT)/bt_$(GATE_UNIT).v
gate_dir = $(GATE_OUT)/$(GATE_UNIT)

.PHONY: gate gate-smoke gate-reset gate-reset-run gate-netlist

gate: gate-reset gate-smoke

gate-netlist:
	@test "$(SYNTH_RAMS)" = macros || { echo "gate: the netlist must hold its macros (SYNTH_RAMS=macros)"; exit 1; }
	@test -f $(gate_netlist) || $(synth_make) $(if $(filter top,$(GATE_UNIT)),synth-top,synth-$(GATE_UNIT)) \
	  || test -f $(gate_netlist)
	@test -f $(gate_netlist) || { echo "gate: $(gate_netlist) is missing"; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || { echo "gate: no cell models in $(GATE_CELL_DIR)"; exit 1; }

# The top-level tests on the RTL top with the unit's netlist in place of its RTL, in every
# instance of it (four for a unit of bt_core), or on the netlist of the whole top (GATE_UNIT=top).
# The cell models run without their timing, so registers start unknown.
gate-smoke: gate-netlist
	@command -v $(GATE_SIM) >/dev/null || { echo "gate: $(GATE_SIM) is not installed"; exit 1; }
	@rm -rf $(gate_dir)/tests && mkdir -p $(gate_dir)/tests
	@{ echo "-nospecify"; \
	  for file in $(gate_cells); do echo "$$file"; done; \
	  if [ "$(GATE_UNIT)" = top ]; then \
	    grep -E '^rtl/pkg/' rtl/bt_top.f; \
	  else \
	    grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' rtl/bt_top.f | grep -v -E '(^|/)bt_$(GATE_UNIT)\.sv$$'; \
	    grep -E '^rtl/common/bt_ram_macro_' rtl/common/common.f; \
	  fi; \
	  for file in $(gate_macros); do echo "$$file"; done; \
	  echo "$(gate_netlist)"; } | awk '!seen[$$0]++' > $(gate_dir)/files.f
	@echo "gate-smoke: $(GATE_TESTS) with bt_$(GATE_UNIT) as gates in $(gate_dir)"
	@tools/cocotb_sim.sh -f $(gate_dir)/files.f -s dv/top/tb_top.sv -t tb_top -m top_tests -o $(gate_dir)/tests \
	  -p $(CURDIR)/dv:$(CURDIR)/dv/top $(GATE_TESTS)

# each netlist from unknown state through reset, inputs held at 0
gate-reset-run: gate-netlist
	@command -v $(GATE_SIM) >/dev/null || { echo "gate: $(GATE_SIM) is not installed"; exit 1; }
	@python3 tools/gate_reset.py --netlist $(gate_netlist) --top bt_$(GATE_UNIT) --out $(gate_dir)/reset \
	  --simulator $(GATE_SIM) $(gate_cells) $(gate_macros)

gate-reset:
	@failed=""; for unit in $(GATE_RESET_UNITS); do \
	  $(synth_make) gate-reset-run GATE_UNIT=$$unit || failed="$$failed $$unit"; done; \
	test -z "$$failed" || { echo "gate-reset: unknown control outputs or no result:$$failed"; exit 1; }
