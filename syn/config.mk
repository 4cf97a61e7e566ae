# set by the caller: BT_ROOT, BT_UNIT, BT_NETLIST, BT_LEF_DIR and BT_LIB_DIR
export PLATFORM = asap7

export DESIGN_NAME = bt_$(BT_UNIT)
export DESIGN_NICKNAME = bt_$(BT_UNIT)
export SYNTH_NETLIST_FILES = $(BT_NETLIST)
export VERILOG_FILES = $(BT_NETLIST)
export SDC_FILE = $(BT_ROOT)/syn/bt_top.sdc

# every macro shape that the ram wrappers can pick; a shape that a unit does not use costs nothing
BT_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_256x32 fakeram_512x8 fakeram7_64x28 \
  fakeram7_64x25 fakeram_32x46 fakeram_64x22 fakeram7_64x21 fakeram_64x20
# The caller writes corrected copies of the abstracts in BT_FIXED_MACROS into BT_LEF_DIR, with
# their M4 supply rails kept 0.072 um from the signal pins (syn/macro_lef.py).
BT_FIXED_MACROS = fakeregfile_128x64
macro_lef = $(if $(filter $(1),$(BT_FIXED_MACROS)),$(BT_LEF_DIR),$(PLATFORM_DIR)/lef)/$(1).lef
export ADDITIONAL_LEFS = $(foreach macro,$(BT_MACROS),$(call macro_lef,$(macro)))

# The macros require 50 ps of hold at every input, at both corners, where a register's
# clock-to-output at BC is about 40 ps. With BT_MACRO_CLOCK_EARLY set (ns), the caller writes
# copies of the models into BT_LIB_DIR whose clock pins carry a clock tree path of that delay
# (syn/macro_lib.py), so the tree clocks the macros early. The layout then takes the macros for
# hard blocks and buffers every net near them for sharper edges, which cost bt_harq and bt_load
# far more routing than the hold buffers it saved, so the platform's models are read.
BT_MACRO_CLOCK_EARLY =
macro_lib_dir = $(if $(BT_MACRO_CLOCK_EARLY),$(BT_LIB_DIR),$(PLATFORM_DIR)/lib/NLDM)
export ADDITIONAL_LIBS = $(foreach macro,$(BT_MACROS),$(macro_lib_dir)/$(macro).lib)

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan; bt_disp has 1,303 ports on 1,300 cells, so its die is sized by its pins
utilization_disp = 10
utilization_core = 35
export CORE_UTILIZATION = $(or $(utilization_$(BT_UNIT)),45)
# bt_load is taller than wide, so that the band between its two rows of lane groups has room
# for the fill assembly and the lane-group shifts (syn/macros_load.tcl)
aspect_ratio_load = 1.25
export CORE_ASPECT_RATIO = $(or $(aspect_ratio_$(BT_UNIT)),1)
export CORE_MARGIN = 2
# bt_core's global routing overflowed in the middle of its die, where the decoder's lane logic
# sits between the macro columns at the density the other units take, so its cells are spread
# further and it also routes on M8
place_density_core = 0.45
# bt_chk has no macros, and its global routing overflowed by one track among the XOR gates of
# its unpacker and CRC, which the placer packed at the density of the other units
place_density_chk = 0.50
export PLACE_DENSITY = $(or $(place_density_$(BT_UNIT)),0.60)

# Units with fakeregfile_128x64 columns keep more room to the left and right of each macro, where
# its pins are, because global routing overflowed next to those pins with 2 um.
macro_halo_ingest = 4 2
macro_halo_out = 8 2
macro_halo_rrec = 4 2
# bt_harq overflowed by three M8 tracks over the pin edge of one land_ram macro with 4 um
macro_halo_harq = 6 2
# the pin edges of bt_load's fakeram7_128x64 columns face their channels (syn/macros_load.tcl)
macro_halo_load = 4 2
macro_halo_core = 4 2
# bt_enc_jobq and bt_enc_ldpc overflowed by one or two M6 tracks at the pin column of a
# fakeregfile_64x64 with 2 um, and bt_enc_rm where the write data of one fakeregfile_128x64
# crossed its neighbour, so the encoder keeps 4 um there throughout
macro_halo_enc_jobq = 4 2
macro_halo_enc_ldpc = 4 2
macro_halo_enc_rm = 4 2
macro_halo_enc_top = 4 2
export MACRO_PLACE_HALO = $(or $(macro_halo_$(BT_UNIT)),2 2)

# A unit with a macro script of its own (syn/macros_<unit>.tcl) has its macros placed by it in
# columns whose pins face channels of logic, and its pins kept to the channels' ends by
# syn/pins_<unit>.tcl. The macro placer places the macros of the other units.
export MACRO_PLACEMENT_TCL = $(wildcard $(BT_ROOT)/syn/macros_$(BT_UNIT).tcl)
export PRE_IO_PLACEMENT_TCL = $(wildcard $(BT_ROOT)/syn/pins_$(BT_UNIT).tcl)
# the flow drops MACRO_PLACE_HALO after the floorplan, and the pin script needs it
export BT_MACRO_HALO = $(MACRO_PLACE_HALO)

# Pins stand at least four tracks apart in bt_chk, where the 256 bits of its reorder-buffer
# words were packed into 28 um of the edge beside the unpacker and CRC logic that drive them.
# With them spread, its one track of overflow stayed among those gates until the cells were
# also placed at a lower density (place_density_chk).
place_pins_args_chk = -min_distance 4 -min_distance_in_tracks
export PLACE_PINS_ARGS = $(place_pins_args_$(BT_UNIT))

# The macros block M1 to M4, so only M6 runs horizontally over them, and global routing
# overflowed on M6 over and beside the macros of bt_harq and bt_load. Such units also route on
# M8.
routing_top_harq = M8
routing_top_load = M8
routing_top_core = M8
export MAX_ROUTING_LAYER = $(or $(routing_top_$(BT_UNIT)),M7)

# Hold is repaired to 20 ps beyond the check, in the clock tree stage on the placement's wires
# and after global routing on its estimate, because the routed clock tree and wires can take
# that much from a path that the repair left at zero. bt_out keeps the settings of its best
# layout, which was made without the margin.
hold_margin_out = 0
# In bt_load the tree reaches the macros about 230 ps before the decoder read registers that
# they feed, and the estimate before routing put the macros' clock 65 ps later than the routed
# tree has it, so these paths lost 35 ps after the repair with 20 ps.
hold_margin_load = 50
# In bt_harq a slot-table macro's write address missed hold by 2 ps at the fast corner after
# the repair with 20 ps.
hold_margin_harq = 40
export HOLD_SLACK_MARGIN = $(or $(hold_margin_$(BT_UNIT)),20)

# A unit whose routing has not converged by this pass is reported with its violations, so that
# one unit cannot hold the run for an hour.
export DETAILED_ROUTE_END_ITERATION = 20

# the fake macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# the reset port is timed from clock tree synthesis on
export PRE_CTS_TCL = $(BT_ROOT)/syn/cts_ports.tcl
