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
# bt_out's 1,024 reorder-data pins come in on one edge beside its reorder-buffer macros, and
# global routing overflowed there by 17 tracks at 45 %
utilization_out = 35
# bt_rrec's slice channels (syn/macros_rrec.tcl) overflowed at a column's pin edge with 22 um;
# they are 26 um wide, and the larger die keeps the middle channel's width
utilization_rrec = 40
# bt_load overflowed in its band and at the pin edges of its columns at 45 %
utilization_load = 40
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

# bt_dec's global placement stopped swelling its cyclic shifts once its own estimate of the
# routes stood at the target (1.0), and global routing then overflowed by 7,400 tracks around
# them, so its cells swell until the estimate is down to 0.8, on a larger die
utilization_dec = 35
gpl_args_dec = -routability_target_rc_metric 0.8 -routability_max_inflation_ratio 5
export GLOBAL_PLACEMENT_ARGS = $(gpl_args_$(BT_UNIT))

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
# bt_load's read data leave in 384-bit groups at the ends of its tiles, two tracks apart
place_pins_args_load = -min_distance 2 -min_distance_in_tracks
export PLACE_PINS_ARGS = $(place_pins_args_$(BT_UNIT))

# The macros block M1 to M4, so only M6 runs horizontally over them, and global routing
# overflowed on M6 over and beside the macros of bt_harq and bt_load. Such units also route on
# M8.
routing_top_harq = M8
routing_top_core = M8
# bt_rrec and bt_out kept one track of overflow at a column's pin edge, where M6 was the only
# horizontal layer over the macros. bt_load and bt_dec also route on M9, because M8 alone left
# Min Step violations on M8 where it was full in bt_load, and most of bt_dec's overflow was
# vertical.
routing_top_rrec = M8
routing_top_out = M8
routing_top_load = M9
routing_top_dec = M9
export MAX_ROUTING_LAYER = $(or $(routing_top_$(BT_UNIT)),M7)

# Hold is repaired to 20 ps beyond the check, in the clock tree stage on the placement's wires
# and after global routing on its estimate, because the routed clock tree and wires can take
# that much from a path that the repair left at zero. bt_out keeps the settings of its best
# layout, which was made without the margin.
hold_margin_out = 0
# In bt_load the hold of the paths from the macros to the decoder read registers moves with the
# routed tree, so it keeps 40 ps.
hold_margin_load = 40
# In bt_harq a slot-table macro's write address missed hold by 2 ps at the fast corner after
# the repair with 20 ps.
hold_margin_harq = 40
export HOLD_SLACK_MARGIN = $(or $(hold_margin_$(BT_UNIT)),20)

# Global routing still gained in its last rounds at the flow's 30 in bt_rrec, bt_out and
# bt_load, so it may take up to 100.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 100 -congestion_report_iter_step 5 -verbose
# Detailed routing takes the router's own limit of passes. With 20, bt_load ended with two
# violations on M8 that its last passes had cleared and its final clean-up brought back.
export DETAILED_ROUTE_END_ITERATION = 64

# the fake macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# the reset port is timed from clock tree synthesis on
export PRE_CTS_TCL = $(BT_ROOT)/syn/cts_ports.tcl
