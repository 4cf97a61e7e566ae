# every proof in this folder; any failure, undecided proof or time-out fails the target
ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/formal
TIME_LIMIT ?= 900

ROB_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f \
           $(ROOT)/rtl/out/out.f)
ROB_TASKS := order order_cover drain room room_cover
HAZ_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/harq/harq.f)
HAZ_TASKS := order order_cover bound

PROOFS := $(addprefix rob_,$(ROB_TASKS)) $(addprefix haz_,$(HAZ_TASKS))

.PHONY: all lint clean $(PROOFS)

all: $(PROOFS)

# sources as absolute paths, read by the sby scripts from the build folder
$(BUILD)/rob.f: Makefile $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f $(ROOT)/rtl/out/out.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(ROB_RTL)) $(CURDIR)/bt_rob_fv.sv \
	  $(CURDIR)/bt_rob_env_fv.sv > $@

$(BUILD)/haz.f: Makefile $(ROOT)/rtl/common/common.f $(ROOT)/rtl/harq/harq.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(HAZ_RTL)) $(CURDIR)/bt_haz_fv.sv \
	  $(CURDIR)/bt_haz_env_fv.sv > $@

$(addprefix rob_,$(ROB_TASKS)): rob_%: $(BUILD)/rob.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/rob_$* rob.sby $*

$(addprefix haz_,$(HAZ_TASKS)): haz_%: $(BUILD)/haz.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/haz_$* haz.sby $*

# the concurrent forms, as the simulators read them
SVA_FLAGS := --lint-only -Wall --assert -DBT_SVA $(ROOT)/rtl/lint_waivers.vlt $(ROOT)/rtl/pkg/bt_pkg.sv

lint:
	verilator $(SVA_FLAGS) bt_rob_fv.sv --top-module bt_rob_fv
	verilator $(SVA_FLAGS) $(ROOT)/rtl/harq/bt_harq_pkg.sv bt_haz_fv.sv --top-module bt_haz_fv
	slang --quiet -Wextra -DBT_SVA $(ROOT)/rtl/pkg/bt_pkg.sv bt_rob_fv.sv --top bt_rob_fv
	slang --quiet -Wextra -DBT_SVA $(ROOT)/rtl/pkg/bt_pkg.sv $(ROOT)/rtl/harq/bt_harq_pkg.sv \
	  bt_haz_fv.sv --top bt_haz_fv

clean:
	rm -rf $(BUILD)
