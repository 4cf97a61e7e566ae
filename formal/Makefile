# the proofs that CI runs; any failure, undecided proof or time-out fails the target
ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/formal
TIME_LIMIT ?= 900
EXTRA_TIME_LIMIT ?= 3600

ROB_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f \
           $(ROOT)/rtl/out/out.f)
ROB_TASKS := order order_cover drain
ROB_EXTRA := room room_cover
HAZ_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/harq/harq.f)
HAZ_TASKS := order order_cover bound table pair
SLOT_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f) rtl/harq/bt_harq_pkg.sv \
            rtl/harq/bt_harq_slot.sv
SLOT_TASKS := prove cover
WR_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f) rtl/out/bt_out_pkg.sv \
          rtl/out/bt_out_burst.sv rtl/out/bt_out_wr.sv
WR_TASKS := rate rate_tags rate_cover
WR_EXTRA := queue_bmc
ENC_PACK_TASKS := prove cover
DISP_CLOSE_RTL := rtl/pkg/bt_pkg.sv $(shell cat $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f)
DISP_CLOSE_TASKS := prove cover
ENC_PACK_EXTRA := prove_full
QUEUE_JOBS ?= $(shell nproc)
ENC_HAND_RTL := rtl/enc/bt_enc_hand.sv
ENC_HAND_TASKS := prove cover

PROOFS := $(addprefix rob_,$(ROB_TASKS)) $(addprefix haz_,$(HAZ_TASKS)) $(addprefix slot_,$(SLOT_TASKS)) \
          wr_queue $(addprefix wr_,$(WR_TASKS)) $(addprefix enc_hand_,$(ENC_HAND_TASKS)) \
          $(addprefix enc_pack_,$(ENC_PACK_TASKS)) $(addprefix disp_close_,$(DISP_CLOSE_TASKS))
EXTRA := $(addprefix rob_,$(ROB_EXTRA)) $(addprefix wr_,$(WR_EXTRA)) $(addprefix enc_pack_,$(ENC_PACK_EXTRA))

.PHONY: all extra lint sim sim-second sim-second-enc clean $(PROOFS) $(EXTRA)

all: $(PROOFS)

# the bounded room check, the bounded run of the write queue lemmas and the full-width packer
# proof, left out of CI for their run time
extra: $(EXTRA)

# sources as absolute paths, read by the sby scripts from the build folder
$(BUILD)/rob.f: Makefile $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f $(ROOT)/rtl/out/out.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(ROB_RTL)) $(CURDIR)/bt_rob_fv.sv \
	  $(CURDIR)/bt_rob_env_fv.sv > $@

$(BUILD)/haz.f: Makefile $(ROOT)/rtl/common/common.f $(ROOT)/rtl/harq/harq.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(HAZ_RTL)) $(CURDIR)/bt_haz_fv.sv \
	  $(CURDIR)/bt_haz_env_fv.sv $(CURDIR)/bt_haz_table_env_fv.sv $(CURDIR)/bt_haz_pair_env_fv.sv > $@

$(BUILD)/slot.f: Makefile $(ROOT)/rtl/common/common.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(SLOT_RTL)) $(CURDIR)/bt_slot_fv.sv \
	  $(CURDIR)/bt_slot_env_fv.sv > $@

$(BUILD)/wr.f: Makefile $(ROOT)/rtl/common/common.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(WR_RTL)) $(CURDIR)/bt_wr_env_fv.sv > $@

$(BUILD)/enc_hand.f: Makefile
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(ENC_HAND_RTL)) $(CURDIR)/bt_enc_hand_fv.sv \
	  $(CURDIR)/bt_enc_hand_env_fv.sv > $@

$(BUILD)/enc_pack.f: Makefile
	@mkdir -p $(BUILD)
	@printf '%s\n' $(ROOT)/rtl/enc/bt_enc_out_pack.sv $(CURDIR)/bt_enc_pack_fv.sv \
	  $(CURDIR)/bt_enc_pack_env_fv.sv > $@

$(BUILD)/disp_close.f: Makefile $(ROOT)/rtl/common/common.f $(ROOT)/rtl/disp/disp.f
	@mkdir -p $(BUILD)
	@printf '%s\n' $(addprefix $(ROOT)/,$(DISP_CLOSE_RTL)) $(CURDIR)/bt_disp_close_fv.sv \
	  $(CURDIR)/bt_disp_close_env_fv.sv > $@

$(EXTRA): TIME_LIMIT := $(EXTRA_TIME_LIMIT)

$(addprefix rob_,$(ROB_TASKS) $(ROB_EXTRA)): rob_%: $(BUILD)/rob.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/rob_$* rob.sby $*

$(addprefix haz_,$(HAZ_TASKS)): haz_%: $(BUILD)/haz.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/haz_$* haz.sby $*

$(addprefix slot_,$(SLOT_TASKS)): slot_%: $(BUILD)/slot.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/slot_$* slot.sby $*

$(addprefix wr_,$(WR_TASKS) $(WR_EXTRA)): wr_%: $(BUILD)/wr.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/wr_$* wr.sby $*

$(addprefix enc_hand_,$(ENC_HAND_TASKS)): enc_hand_%: $(BUILD)/enc_hand.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/enc_hand_$* enc_hand.sby $*

$(addprefix enc_pack_,$(ENC_PACK_TASKS) $(ENC_PACK_EXTRA)): enc_pack_%: $(BUILD)/enc_pack.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/enc_pack_$* enc_pack.sby $*

$(addprefix disp_close_,$(DISP_CLOSE_TASKS)): disp_close_%: $(BUILD)/disp_close.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/disp_close_$* disp_close.sby $*

# the base case by sby over the first two steps, because the induction step leaves out paths
# through the initial state, then the step one assertion at a time on the same model
wr_queue: $(BUILD)/wr.f
	timeout $(TIME_LIMIT) sby -f -d $(BUILD)/wr_queue wr.sby queue
	timeout $(TIME_LIMIT) python3 induct.py --jobs $(QUEUE_JOBS) \
	  $(BUILD)/wr_queue/model/design_smt2.smt2

# the concurrent forms, as the simulators read them
SVA_FLAGS := --lint-only -Wall --assert -DBT_SVA $(ROOT)/rtl/lint_waivers.vlt $(ROOT)/rtl/pkg/bt_pkg.sv
HARQ_PKG := $(ROOT)/rtl/harq/bt_harq_pkg.sv

lint:
	verilator $(SVA_FLAGS) bt_rob_fv.sv --top-module bt_rob_fv
	verilator $(SVA_FLAGS) $(HARQ_PKG) bt_haz_fv.sv --top-module bt_haz_fv
	verilator $(SVA_FLAGS) $(HARQ_PKG) bt_slot_fv.sv --top-module bt_slot_fv
	verilator $(SVA_FLAGS) bt_enc_pack_fv.sv --top-module bt_enc_pack_fv
	verilator $(SVA_FLAGS) bt_enc_hand_fv.sv --top-module bt_enc_hand_fv
	slang --quiet -Wextra -DBT_SVA $(ROOT)/rtl/pkg/bt_pkg.sv bt_rob_fv.sv --top bt_rob_fv
	slang --quiet -Wextra -DBT_SVA bt_enc_hand_fv.sv --top bt_enc_hand_fv
	slang --quiet -Wextra -DBT_SVA $(ROOT)/rtl/pkg/bt_pkg.sv $(HARQ_PKG) bt_haz_fv.sv --top bt_haz_fv
	slang --quiet -Wextra -DBT_SVA $(ROOT)/rtl/pkg/bt_pkg.sv $(HARQ_PKG) bt_slot_fv.sv --top bt_slot_fv
	slang --quiet -Wextra -DBT_SVA bt_enc_pack_fv.sv --top bt_enc_pack_fv

# the concurrent forms bound into the HARQ unit bench and the top-level tests
sim:
	cd $(ROOT) && python3 -m pytest -q -n 2 -p no:cacheprovider formal/sim_bind.py

# the top-level tests with the checkers bound in, on the second simulator
SECOND_TESTS ?= test_smoke test_random_jobs test_harq_retx_behind_writeback test_harq_slot_reuse
SECOND_JOBS ?= $(shell nproc)
sim-second: $(BUILD)/bound_top.f
	cd $(ROOT) && SIM_JOBS=$(SECOND_JOBS) tools/cocotb_sim.sh -f $(BUILD)/bound_top.f -s dv/top/tb_top.sv -t tb_top \
	  -m top_tests -o $(BUILD)/second -p $(ROOT)/dv:$(ROOT)/dv/top -j $(SECOND_JOBS) $(SECOND_TESTS)

$(BUILD)/bound_top.f: Makefile $(ROOT)/rtl/bt_top.f
	@mkdir -p $(BUILD)
	@printf '%s\n' -DBT_SVA $(addprefix $(ROOT)/,$(shell cat $(ROOT)/rtl/bt_top.f)) \
	  $(addprefix $(CURDIR)/,bt_rob_fv.sv bt_rob_bind_fv.sv bt_haz_fv.sv bt_haz_bind_fv.sv \
	  bt_slot_fv.sv bt_slot_bind_fv.sv) > $@

# the encoder's top-level tests with the hand-over checkers bound in, on the second simulator
ENC_SECOND_TESTS ?= $(shell cd $(ROOT) && python3 -c 'import sys; sys.path[:0] = ["dv", "dv/enc"]; \
  import test_enc_top; print(*test_enc_top.TESTS)')
sim-second-enc: $(BUILD)/bound_enc.f
	@test -n "$(ENC_SECOND_TESTS)" || { echo "sim-second-enc: no encoder tests listed"; exit 1; }
	cd $(ROOT) && SIM_JOBS=$(SECOND_JOBS) tools/cocotb_sim.sh -f $(BUILD)/bound_enc.f -s dv/enc/tb_enc_top.sv \
	  -t tb_enc_top -m enc_tests -o $(BUILD)/second_enc -p $(ROOT)/dv:$(ROOT)/dv/enc:$(ROOT)/dv/top -j $(SECOND_JOBS) \
	  $(ENC_SECOND_TESTS)

# the encoder's list names other lists, which are expanded here
$(BUILD)/bound_enc.f: Makefile $(ROOT)/rtl/bt_enc_top.f
	@mkdir -p $(BUILD)
	@{ echo -DBT_SVA; cd $(ROOT) && python3 -c 'import sys; sys.path[:0] = ["dv"]; \
	  from env.flist import read_file_list; print(*read_file_list("rtl/bt_enc_top.f"), sep="\n")'; \
	  printf '%s\n' $(addprefix $(CURDIR)/,bt_enc_hand_fv.sv bt_enc_hand_bind_fv.sv); } > $@

clean:
	rm -rf $(BUILD)
