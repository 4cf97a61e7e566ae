# top-level cocotb tests on Poppy, the team simulator
SIM2_TESTS ?= test_smoke test_random_jobs
SIM2_OUT ?= build/top_sim2

.PHONY: test-sim2

test-sim2:
	tools/cocotb_sim.sh -f rtl/bt_top.f -s dv/top/tb_top.sv -t tb_top -m top_tests -o $(SIM2_OUT) \
	  -p $(CURDIR)/dv:$(CURDIR)/dv/top $(SIM2_TESTS)
