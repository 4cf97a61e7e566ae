SYNTH_TOOL ?= gatesyn
STA_TOOL ?= laypnr
SYNTH_OUT ?= build/syn
SYNTH_THREADS ?= 2
SYNTH_ENDPOINTS ?= 200000
SYNTH_SDC ?= syn/bt_top.sdc
SYNTH_STAGES ?=
SYNTH_KEEP ?=
SYNTH_CROSSINGS ?= 0
SYNTH_PATHS ?= 1
SYNTH_PIN_TREES ?= 16
synth_make = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# The ram wrappers are built as they are, with arrays above 4,096 bits in PDK macros. With
# SYNTH_RAMS=boxes they are black boxes, and with SYNTH_RAMS=mock each large array is cut to
# one word, so that paths at the ram ports are timed as at a register.
SYNTH_RAMS ?= macros
SYNTH_RAM_MODULES = bt_ram_1rw bt_ram_1r1w
SYNTH_BOXES = $(if $(filter boxes,$(SYNTH_RAMS)),$(SYNTH_RAM_MODULES))
SYNTH_MOCK = $(if $(filter mock,$(SYNTH_RAMS)),1,0)

ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
asap7_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_$(1)_nldm_211120.lib.gz \
  INVBUF_RVT_$(1)_nldm_220122.lib.gz OA_RVT_$(1)_nldm_211120.lib.gz SEQ_RVT_$(1)_nldm_220123.lib \
  SIMPLE_RVT_$(1)_nldm_211120.lib.gz)
SYNTH_WC_LIBS = $(call asap7_libs,SS)
SYNTH_BC_LIBS = $(call asap7_libs,FF)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH = TIEHIx1_ASAP7_75t_R H
SYNTH_TIE_LOW = TIELOx1_ASAP7_75t_R L

# units, each with its top and sources
SYNTH_COMMON := rtl/pkg/bt_pkg.sv rtl/pkg/bt_bg_pkg.sv rtl/pkg/bt_order_pkg.sv -f rtl/common/common.f
SYNTH_CORE_FILES := -f rtl/dec/dec.f -f rtl/core/core.f
SYNTH_ENC_UNITS := enc_csr enc_jobq enc_seg enc_ldpc enc_rm enc_out
SYNTH_UNITS := csr jobq disp ingest rrec harq out load chk dec core core_pack bg_rom $(SYNTH_ENC_UNITS)

csr_TOP := bt_csr
csr_FILES := -f rtl/csr/csr.f
jobq_TOP := bt_jobq
jobq_FILES := -f rtl/jobq/jobq.f
disp_TOP := bt_disp
disp_FILES := -f rtl/disp/disp.f
ingest_TOP := bt_ingest
ingest_FILES := -f rtl/ingest/ingest.f
rrec_TOP := bt_rrec
rrec_FILES := -f rtl/rrec/rrec.f
harq_TOP := bt_harq
harq_FILES := -f rtl/harq/harq.f
# The trees cost bt_harq 12 ps of its estimate on the input path from i_blk to o_blk_ready,
# and its netlist meets timing without them, so it is built without.
harq_PIN_TREES := 0
out_TOP := bt_out
out_FILES := -f rtl/out/out.f
load_TOP := bt_load
load_FILES := $(SYNTH_CORE_FILES)
chk_TOP := bt_chk
chk_FILES := $(SYNTH_CORE_FILES)
dec_TOP := bt_dec
dec_FILES := -f rtl/dec/dec.f
core_TOP := bt_core
core_FILES := $(SYNTH_CORE_FILES)
core_pack_TOP := bt_core_pack
core_pack_FILES := $(SYNTH_CORE_FILES)
bg_rom_TOP := bt_bg_rom
bg_rom_FILES := -f rtl/dec/bg_rom.f

# encoder units, each on the packages and shared modules of the encoder's list
SYNTH_ENC_COMMON := $(shell sed -e '/^-f rtl\/enc\//d' -e '/^-f rtl\/ingest\//d' -e '/bt_enc_top\.sv$$/d' rtl/bt_enc_top.f)
$(foreach unit,$(SYNTH_ENC_UNITS) enc_top,$(eval $(unit)_COMMON := $$(SYNTH_ENC_COMMON)))
enc_csr_TOP := bt_enc_csr
enc_csr_FILES := -f rtl/enc/bt_enc_csr.f
enc_jobq_TOP := bt_enc_jobq
enc_jobq_FILES := -f rtl/enc/bt_enc_jobq.f
enc_seg_TOP := bt_enc_seg
# bt_enc_seg takes its count width from the ingest package, which the encoder's list names with bt_ingest
enc_seg_FILES := rtl/ingest/bt_ingest_pkg.sv -f rtl/enc/bt_enc_seg.f
enc_ldpc_TOP := bt_enc_ldpc
enc_ldpc_FILES := -f rtl/enc/bt_enc_ldpc.f
enc_rm_TOP := bt_enc_rm
enc_rm_FILES := -f rtl/enc/bt_enc_rm.f
enc_out_TOP := bt_enc_out
enc_out_FILES := -f rtl/enc/bt_enc_out.f
# the whole encoder, flat, with the paths between its units listed
enc_top_TOP := bt_enc_top
enc_top_FILES := -f rtl/bt_enc_top.f
enc_top_CROSSINGS := 20000

SYNTH_NAME ?= $(SYNTH_TOP)
synth_dir = $(SYNTH_OUT)/$(SYNTH_NAME)$(if $(filter boxes mock,$(SYNTH_RAMS)),_$(SYNTH_RAMS))

.PHONY: synth-run synth-units synth-top synth-summary

# one build: SYNTH_TOP and SYNTH_FILES (files and -f lists) name it
synth-run:
	@test -n "$(SYNTH_TOP)" && test -n "$(SYNTH_FILES)" || { echo "synth-run: SYNTH_TOP and SYNTH_FILES must be set"; exit 1; }
	@command -v $(SYNTH_TOOL) >/dev/null || { echo "synth-run: $(SYNTH_TOOL) is not installed"; exit 1; }
	@command -v $(STA_TOOL) >/dev/null || { echo "synth-run: $(STA_TOOL) is not installed"; exit 1; }
	@for file in $(SYNTH_SDC) $(SYNTH_WC_LIBS) $(SYNTH_BC_LIBS); do \
	  test -f $$file || { echo "synth-run: $$file is missing"; exit 1; }; done
	@test -n "$(SYNTH_MACRO_LIBS)" || { echo "synth-run: no macro libraries in $(ASAP7_LIB_DIR)"; exit 1; }
	@rm -rf $(synth_dir) && mkdir -p $(synth_dir)
	@expand() { while read -r line; do case "$$line" in \
	    ''|//*|'#'*) ;; \
	    '-f '*) list=$${line#-f }; test -f "$$list" || { echo "synth-run: $$list is missing"; exit 1; }; expand < "$$list";; \
	    *) echo "$$line" >> $(synth_dir)/files.all;; esac; done; }; \
	set -- $(SYNTH_FILES); while [ $$# -gt 0 ]; do \
	  if [ "$$1" = -f ]; then \
	    test -f "$$2" || { echo "synth-run: $$2 is missing"; exit 1; }; \
	    expand < "$$2"; \
	    shift 2; \
	  else echo "$$1" >> $(synth_dir)/files.all; shift; fi; done
	@awk '!seen[$$0]++' $(synth_dir)/files.all > $(synth_dir)/files.lst
	@while read -r file; do test -f "$$file" || { echo "synth-run: $$file is missing"; exit 1; }; done \
	  < $(synth_dir)/files.lst
	@echo "synth-run: $(SYNTH_TOP) in $(synth_dir)"
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT_DIR=$(synth_dir) SYNTH_FILE_LIST=$(synth_dir)/files.lst \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_LIBS="$(SYNTH_WC_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_TIE_HIGH="$(SYNTH_TIE_HIGH)" SYNTH_TIE_LOW="$(SYNTH_TIE_LOW)" \
	SYNTH_BOXES="$(SYNTH_BOXES)" SYNTH_MOCK=$(SYNTH_MOCK) SYNTH_KEEP="$(SYNTH_KEEP)" \
	SYNTH_SDC=$(SYNTH_SDC) SYNTH_STAGES="$(SYNTH_STAGES)" SYNTH_ENDPOINTS=$(SYNTH_ENDPOINTS) SYNTH_PATHS=$(SYNTH_PATHS) \
	SYNTH_PIN_TREES=$(SYNTH_PIN_TREES) \
	  $(SYNTH_TOOL) --run-record $(synth_dir)/synth.run.json tools/synth.tcl > $(synth_dir)/synth.log 2>&1 \
	  || { tail -20 $(synth_dir)/synth.log; echo "synth-run: synthesis of $(SYNTH_TOP) failed"; exit 1; }
	@STA_CORNER=wc STA_LIBS="$(SYNTH_WC_LIBS) $(SYNTH_MACRO_LIBS)" STA_NETLIST=$(synth_dir)/$(SYNTH_TOP).v \
	STA_TOP=$(SYNTH_TOP) STA_SDC=$(SYNTH_SDC) STA_OUT_DIR=$(synth_dir) STA_CROSSINGS=$(SYNTH_CROSSINGS) \
	  $(STA_TOOL) -exit syn/sta.tcl > $(synth_dir)/sta_wc.log 2>&1 \
	  || { tail -20 $(synth_dir)/sta_wc.log; echo "synth-run: slow-corner timing failed"; exit 1; }
	@STA_CORNER=bc STA_LIBS="$(SYNTH_BC_LIBS) $(SYNTH_MACRO_LIBS)" STA_NETLIST=$(synth_dir)/$(SYNTH_TOP).v \
	STA_TOP=$(SYNTH_TOP) STA_SDC=$(SYNTH_SDC) STA_OUT_DIR=$(synth_dir) STA_CROSSINGS=$(SYNTH_CROSSINGS) \
	  $(STA_TOOL) -exit syn/sta.tcl > $(synth_dir)/sta_bc.log 2>&1 \
	  || { tail -20 $(synth_dir)/sta_bc.log; echo "synth-run: fast-corner timing failed"; exit 1; }
	@$(SYNTH_TOOL) elab --top $(SYNTH_TOP) $(addprefix --blackbox ,$(SYNTH_RAM_MODULES)) --ignore-assertions \
	  -o $(synth_dir)/rams.v $$(cat $(synth_dir)/files.lst) > $(synth_dir)/rams.log 2>&1 \
	  || { tail -20 $(synth_dir)/rams.log; echo "synth-run: listing the rams of $(SYNTH_TOP) failed"; exit 1; }
	@python3 tools/synth_summary.py unit --name $(SYNTH_NAME) --top $(SYNTH_TOP) --dir $(synth_dir) \
	  --macro-libs "$(SYNTH_MACRO_LIBS)" --rams $(SYNTH_RAMS)

# one target per unit (synth-dec and so on), and all of them in turn; the table lists every
# unit, and any failure fails the target
define synth_unit_rule
.PHONY: synth-$(1)
synth-$(1):
	@$$(synth_make) synth-run SYNTH_NAME=$(1) SYNTH_TOP=$$($(1)_TOP) \
	  SYNTH_FILES="$$(or $$($(1)_COMMON),$$(SYNTH_COMMON)) $$($(1)_FILES)" \
	  SYNTH_PIN_TREES=$$(or $$($(1)_PIN_TREES),$$(SYNTH_PIN_TREES)) \
	  SYNTH_CROSSINGS=$$(or $$($(1)_CROSSINGS),$$(SYNTH_CROSSINGS))
endef
$(foreach unit,$(SYNTH_UNITS) enc_top,$(eval $(call synth_unit_rule,$(unit))))

synth-units:
	@failed=""; for unit in $(SYNTH_UNITS); do \
	  $(synth_make) synth-$$unit || failed="$$failed $$unit"; done; \
	python3 tools/synth_summary.py table --out $(SYNTH_OUT) $(SYNTH_UNITS); \
	test -z "$$failed" || { echo "synth-units: failed:$$failed"; exit 1; }

# the shipped top, each core kept as a module; the common list brings the macro files
synth-top:
	@$(synth_make) synth-run SYNTH_NAME=top SYNTH_TOP=bt_top SYNTH_FILES="$(SYNTH_COMMON) -f rtl/bt_top.f" \
	  SYNTH_KEEP=bt_core SYNTH_CROSSINGS=20000 SYNTH_PATHS=0

synth-summary:
	python3 tools/synth_summary.py table --out $(SYNTH_OUT) $(SYNTH_UNITS)

# layout of one unit by the stock flow on laypnr, from its netlist with its macros
LAYOUT_TOOL ?= laypnr
PNR_UNIT ?= csr
# every unit of both blocks; bt_core is laid out as its four units (core_pack, load, dec and chk)
PNR_UNITS ?= csr disp jobq ingest rrec harq out load chk dec core_pack bg_rom $(SYNTH_ENC_UNITS)
PNR_OUT ?= build/syn/pnr
PNR_CORES ?= 4
PNR_SYNTH ?= 1
# seconds after which the router's long steps end early; empty for none
PNR_BUDGET ?=
# macros whose abstracts are corrected at run time (syn/config.mk, syn/macro_lef.py)
PNR_FIXED_MACROS = $(shell sed -n 's/^BT_FIXED_MACROS = //p' syn/config.mk)
# every macro model, copied with its clock pins early (syn/config.mk, syn/macro_lib.py)
PNR_MACROS = $(shell sed -n '/^BT_MACROS = /,/[^\\]$$/p' syn/config.mk | sed -e 's/^BT_MACROS = //' -e 's/\\//')
PNR_MACRO_CLOCK_EARLY = $(shell sed -n 's/^BT_MACRO_CLOCK_EARLY = //p' syn/config.mk)
# laypnr's tree builder spends skew on timing unless -max_skew bounds it. In bt_load it spent up
# to 200 ps, clocking the macros early, and the paths from the macros missed hold after routing.
pnr_cts_args_load = -max_skew 50
pnr_dir = $(PNR_OUT)/$(PNR_UNIT)
pnr_netlist = $(SYNTH_OUT)/$(PNR_UNIT)/bt_$(PNR_UNIT).v

.PHONY: pnr-run pnr-stage pnr-units

pnr-run:
	@command -v $(LAYOUT_TOOL) >/dev/null || { echo "pnr-run: $(LAYOUT_TOOL) is not installed"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr-run: no flow in FLOW_HOME"; exit 1; }
	@test "$(SYNTH_RAMS)" = macros || { echo "pnr-run: layout needs SYNTH_RAMS=macros"; exit 1; }
	@if [ "$(PNR_SYNTH)" = 1 ] || [ ! -f $(pnr_netlist) ]; then \
	  $(synth_make) synth-$(PNR_UNIT) || test -f $(SYNTH_OUT)/$(PNR_UNIT)/summary.txt; fi
	@test -f $(pnr_netlist) || { echo "pnr-run: $(pnr_netlist) is missing"; exit 1; }
	@rm -rf $(pnr_dir) && mkdir -p $(pnr_dir)/lef $(pnr_dir)/lib
	@for macro in $(PNR_FIXED_MACROS); do \
	  python3 syn/macro_lef.py $(FLOW_HOME)/platforms/asap7/lef/$$macro.lef $(pnr_dir)/lef/$$macro.lef || exit 1; done
	@test -n "$(PNR_MACROS)" || { echo "pnr-run: no macro list in syn/config.mk"; exit 1; }
	@test -z "$(PNR_MACRO_CLOCK_EARLY)" || for macro in $(PNR_MACROS); do \
	  python3 syn/macro_lib.py $(PNR_MACRO_CLOCK_EARLY) $(ASAP7_LIB_DIR)/$$macro.lib $(pnr_dir)/lib/$$macro.lib \
	    > /dev/null || exit 1; done
	@echo "pnr-run: bt_$(PNR_UNIT) in $(pnr_dir)"
	@$(MAKE) --no-print-directory -C $(pnr_dir) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  BT_ROOT=$(CURDIR) BT_UNIT=$(PNR_UNIT) BT_NETLIST=$(abspath $(pnr_netlist)) BT_LEF_DIR=$(abspath $(pnr_dir)/lef) \
	  BT_LIB_DIR=$(abspath $(pnr_dir)/lib) $(if $(pnr_cts_args_$(PNR_UNIT)),CTS_ARGS="$(pnr_cts_args_$(PNR_UNIT))") \
	  OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=$(PNR_CORES) \
	  $(if $(PNR_BUDGET),PNR_DEADLINE=$$(( $$(date +%s) + $(PNR_BUDGET) ))) > $(pnr_dir)/flow.log 2>&1 \
	  || { tail -30 $(pnr_dir)/flow.log; echo "pnr-run: layout of bt_$(PNR_UNIT) failed"; exit 1; }
	@CHECK_RESULTS_DIR=$(pnr_dir)/results/asap7/bt_$(PNR_UNIT)/base CHECK_OUT_DIR=$(pnr_dir) \
	CHECK_WC_LIBS="$(SYNTH_WC_LIBS) $(SYNTH_MACRO_LIBS)" CHECK_BC_LIBS="$(SYNTH_BC_LIBS) $(SYNTH_MACRO_LIBS)" \
	  $(LAYOUT_TOOL) -exit syn/layout_check.tcl > $(pnr_dir)/layout_check.log 2>&1 \
	  || { tail -20 $(pnr_dir)/layout_check.log; echo "pnr-run: timing of the layout failed"; exit 1; }
	@python3 syn/layout_report.py --name bt_$(PNR_UNIT) --dir $(pnr_dir) \
	  --logs $(pnr_dir)/logs/asap7/bt_$(PNR_UNIT)/base --reports $(pnr_dir)/reports/asap7/bt_$(PNR_UNIT)/base

# a layout that stopped before its end, timed at both corners at its last finished stage; it is
# never counted as clean
pnr-stage:
	@results=$(pnr_dir)/results/asap7/bt_$(PNR_UNIT)/base; stage=""; \
	for candidate in 5_1_grt 4_cts 3_place 2_floorplan; do \
	  if [ -f $$results/$$candidate.odb ] && [ -f $$results/$$candidate.sdc ]; then stage=$$candidate; break; fi; \
	done; \
	test -n "$$stage" || { echo "pnr-stage: no finished stage in $$results"; exit 1; }; \
	echo "pnr-stage: bt_$(PNR_UNIT) after $$stage"; \
	CHECK_RESULTS_DIR=$$results CHECK_STAGE=$$stage CHECK_OUT_DIR=$(pnr_dir) \
	CHECK_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	CHECK_WC_LIBS="$(SYNTH_WC_LIBS) $(SYNTH_MACRO_LIBS)" CHECK_BC_LIBS="$(SYNTH_BC_LIBS) $(SYNTH_MACRO_LIBS)" \
	  $(LAYOUT_TOOL) -exit syn/stage_check.tcl > $(pnr_dir)/stage_check.log 2>&1 \
	  || { tail -20 $(pnr_dir)/stage_check.log; echo "pnr-stage: timing of $$stage failed"; exit 1; }; \
	python3 syn/layout_report.py --name bt_$(PNR_UNIT) --stage $$stage --dir $(pnr_dir) \
	  --logs $(pnr_dir)/logs/asap7/bt_$(PNR_UNIT)/base --reports $(pnr_dir)/reports/asap7/bt_$(PNR_UNIT)/base

# every unit that is laid out whole, one at a time; any failure fails the target
pnr-units:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(synth_make) pnr-run PNR_UNIT=$$unit || failed="$$failed $$unit"; done; \
	python3 syn/layout_report.py --table --out $(PNR_OUT) $(PNR_UNITS); \
	test -z "$$failed" || { echo "pnr-units: failed or not clean:$$failed"; exit 1; }

# the encoder's units
PNR_ENC_UNITS ?= $(SYNTH_ENC_UNITS)

.PHONY: pnr-enc
pnr-enc:
	@$(synth_make) pnr-units PNR_UNITS="$(PNR_ENC_UNITS)"
