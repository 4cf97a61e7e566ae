# top-level cocotb tests on Poppy, the team simulator
TOP_TEST_LIST = $(shell python3 -c 'import sys; sys.path[:0] = ["dv", "dv/top"]; import conftest, test_top; print(*$(1))')
SIM2_TESTS ?= $(call TOP_TEST_LIST,conftest.top_order(test_top.TESTS))
SIM2_KNOWN ?= $(call TOP_TEST_LIST,test_top.KNOWN_ISSUES)
SIM2_JOBS ?= $(shell nproc)
SIM2_OUT ?= build/top_sim2
ENC_TEST_LIST = $(shell python3 -c 'import sys; sys.path[:0] = ["dv", "dv/enc"]; import test_enc_top; print(*$(1))')
ENC_SIM2_TESTS ?= $(call ENC_TEST_LIST,test_enc_top.TESTS)
ENC_SIM2_KNOWN ?= $(call ENC_TEST_LIST,test_enc_top.KNOWN_ISSUES)
ENC_SIM2_OUT ?= build/enc_sim2

.PHONY: test-sim2 test-sim2-dec test-sim2-enc

test-sim2: test-sim2-dec test-sim2-enc

# the first test builds the model with every core before the rest start on copies of its cache
test-sim2-dec:
	@test -n "$(SIM2_TESTS)" || { echo "test-sim2: no top-level tests listed"; exit 1; }
	SIM_JOBS=$(SIM2_JOBS) tools/cocotb_sim.sh -f rtl/bt_top.f -s dv/top/tb_top.sv -s dv/top/tb_cover.sv -t tb_top \
	  -m top_tests -o $(SIM2_OUT) -p $(CURDIR)/dv:$(CURDIR)/dv/top -j $(SIM2_JOBS) $(addprefix -x ,$(SIM2_KNOWN)) \
	  $(SIM2_TESTS)

test-sim2-enc:
	@test -n "$(ENC_SIM2_TESTS)" || { echo "test-sim2: no encoder tests listed"; exit 1; }
	SIM_JOBS=$(SIM2_JOBS) tools/cocotb_sim.sh -f rtl/bt_enc_top.f -s dv/enc/tb_enc_top.sv -t tb_enc_top \
	  -m enc_tests -o $(ENC_SIM2_OUT) -p $(CURDIR)/dv:$(CURDIR)/dv/enc:$(CURDIR)/dv/top -j $(SIM2_JOBS) \
	  $(addprefix -x ,$(ENC_SIM2_KNOWN)) $(ENC_SIM2_TESTS)
