# Layout of one unit with the stock OpenROAD flow on ASAP7

OLT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
OLT_UNIT ?= olt_dma

# Partitions below a unit's top are read from their parent's file list. A lane is laid out as
# its datapath and two partitions of context banks, because the whole lane is about 74,000 cells.
OLT_FILELIST_olt_lane_ctx_dyn = rtl/olt_ctx.f
OLT_FILELIST_olt_lane_ctx_acc = rtl/olt_ctx.f
OLT_FILELIST_olt_lane_core = rtl/olt_ctx.f
OLT_FILELIST_olt_ctx_shared = rtl/olt_ctx.f
OLT_FILELIST_olt_loop_engine = rtl/olt_loop.f
OLT_FILELIST_olt_loop_disc = rtl/olt_loop.f
OLT_FILELIST_olt_lock_cn0 = rtl/olt_loop.f
OLT_FILELIST_olt_loop_filter = rtl/olt_loop.f
OLT_FILELIST_olt_cordic = rtl/olt_loop.f
OLT_FILELIST_olt_acqbuf = rtl/olt_acq.f
OLT_FILELIST_olt_peak = rtl/olt_acq.f
OLT_FILELIST_olt_acq_feed = rtl/olt_acq.f
OLT_FILELIST_olt_acq_chain = rtl/olt_acq.f
OLT_FILELIST_olt_acq_control = rtl/olt_acq.f
OLT_FILELIST ?= $(or $(OLT_FILELIST_$(OLT_UNIT)),rtl/$(OLT_UNIT).f)

export PLATFORM        = asap7
export DESIGN_NAME     = $(OLT_UNIT)
export DESIGN_NICKNAME = $(OLT_UNIT)

# Read the unit's file list, with its nested lists, and the macro wrappers
OLT_SOURCES := $(shell cd $(OLT_ROOT) && awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' \
                 $(OLT_FILELIST))
export VERILOG_FILES = $(addprefix $(OLT_ROOT)/,$(filter-out +incdir+%,$(OLT_SOURCES))) \
                       $(OLT_ROOT)/rtl/common/olt_ram_1p_macro.sv \
                       $(OLT_ROOT)/rtl/common/olt_ram_1r1w_macro.sv
export VERILOG_INCLUDE_DIRS = $(OLT_ROOT)/rtl/common
export VERILOG_DEFINES = -D OLT_ASAP7_MACROS -D OLT_ASAP7_CELLS

# Units past 40,000 cells are laid out at a reduced size of the same RTL, set through their
# top-level parameters. The acquisition partitions keep 64 of the 1,024 cells, so the four
# drains, broadcast groups and sums remain, and olt_ctx and its shared logic keep one lane of
# eight.
OLT_TOP_PARAMS_olt_acq = Cells 64
OLT_TOP_PARAMS_olt_peak = Cells 64
OLT_TOP_PARAMS_olt_acq_feed = Cells 64
OLT_TOP_PARAMS_olt_acq_chain = Cells 64
OLT_TOP_PARAMS_olt_acq_control = Cells 64
OLT_TOP_PARAMS_olt_ctx = Lanes 1
OLT_TOP_PARAMS_olt_ctx_shared = Lanes 1
export VERILOG_TOP_PARAMS = $(OLT_TOP_PARAMS_$(OLT_UNIT))
export SDC_FILE = $(OLT_ROOT)/syn/pnr/constraint.sdc

# The notch sine tables of olt_dfe are constant and read-only. Yosys infers them as four
# 512 x 15 memories and maps them to logic, so the flow's limit on memory arrays, which is
# meant for stores, is raised for that unit alone.
OLT_MEMORY_MAX_BITS_olt_dfe = 7680
export SYNTH_MEMORY_MAX_BITS = $(or $(OLT_MEMORY_MAX_BITS_$(OLT_UNIT)),4096)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Every macro that the RAM wrappers can place
OLT_MACROS ?= fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
              fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(OLT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OLT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# olt_regs is bounded by its pins (826 on a 132 um2 core), so it gets a sparser core
OLT_UTILIZATION_olt_regs = 20
# olt_codemem's first layout left 919 violations after the first detailed-route iteration, so
# its core is sparser
OLT_UTILIZATION_olt_codemem = 30
# olt_lane_core has 5,667 port bits on 3,284 um2 of cells, so its die is sized by its edge. With
# the pin settings below its placement at 18 % keeps the busiest edge near the 10 connected pins
# per um that one pin layer carried at 12 %.
OLT_UTILIZATION_olt_lane_core = 18
# The context banks, laid out whole as olt_lane_ctx, had 12,046 violations after the first
# detailed-route iteration at 40 %, so their partitions get a sparser core
OLT_UTILIZATION_olt_lane_ctx_dyn = 30
OLT_UTILIZATION_olt_lane_ctx_acc = 30
# olt_ctx_shared's first global route at 40 % ran all its extra iterations at its die edge
OLT_UTILIZATION_olt_ctx_shared = 30
export CORE_UTILIZATION ?= $(or $(OLT_UTILIZATION_$(OLT_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
# The partitions beside the lanes carry over 5,000 port bits each. The first global route of
# olt_lane_core ended with 12 overflows at its die edge, where the pin placer had filled every
# second M4 or M5 track of two edges. Their pins are spread over two layers an edge, at least
# three tracks apart, and kept off the corners.
ifneq ($(filter $(OLT_UNIT),olt_lane_core olt_ctx_shared),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks -corner_avoidance 2
# Give them more routing capacity. The platform's FASTROUTE_TCL fixes the adjustment at 0.25 and
# ignores ROUTING_LAYER_ADJUSTMENT, so the project's own script applies it.
export ROUTING_LAYER_ADJUSTMENT = 0.10
export FASTROUTE_TCL = $(OLT_ROOT)/syn/pnr/fastroute.tcl
endif
# olt_ctx_shared passes the soft reset on as the lane kill, and olt_loop_engine the CORDIC
# requests and the committed channel, with 110 to 250 ps inside the unit, so those pins are
# placed together (syn/pnr/pin_groups.tcl)
ifneq ($(filter $(OLT_UNIT),olt_ctx_shared olt_loop_engine),)
export PRE_IO_PLACEMENT_TCL = $(OLT_ROOT)/syn/pnr/pin_groups.tcl
endif
export MACRO_PLACE_HALO = 2 2
# The automatic macro placer ran for 20 to 33 minutes on these units without finishing, so their
# macros are placed in columns by a script. olt_acqbuf holds the 20 macros of olt_acq, on which it
# ran that long.
OLT_MACRO_SCRIPT_UNITS = olt_dma olt_loop_engine olt_acq olt_acqbuf olt_ctx olt_lane_core olt_ctx_shared
export MACRO_PLACEMENT_TCL = $(if $(filter $(OLT_UNIT),$(OLT_MACRO_SCRIPT_UNITS)),$(OLT_ROOT)/syn/pnr/macros_left.tcl)
# The first global route of olt_loop_engine, with its 18 register files in four columns from the
# left edge, kept about 6,300 overflowed tiles over the columns through 20 extra iterations: every
# pin sits on a macro's left edge, so the nets of the three left columns crossed the others on M6.
# Its columns go to both edges with their pins facing the core, 10 um apart.
OLT_MACRO_SIDES_olt_loop_engine = both
# Each fakeram7_64x256 has its 521 signal pins on one side. In olt_ctx_shared's two columns at
# the left edge those pins faced the die edge and the back of the first column, so their nets
# crossed the macros on M6, and placement estimated an overflow of 408.98 on 4,249 tiles
# (3.22 %). With its columns at both edges the estimate was 33.76 on 217 tiles (0.16 %).
OLT_MACRO_SIDES_olt_ctx_shared = both
# olt_dma's first global route on its present RTL ended with 5 overflows on M5 and M7 at the
# left die edge, where the staging macro's pins faced its record input pins, so its macro also
# turns its pins to the core.
OLT_MACRO_SIDES_olt_dma = both
# olt_lane_core's detailed route with its register files' pins facing the left die edge ended
# with two end-of-line violations on M4 between the read data pins of one macro
OLT_MACRO_SIDES_olt_lane_core = both
OLT_MACRO_CHANNEL_olt_loop_engine = 10
export OLT_MACRO_SIDES = $(or $(OLT_MACRO_SIDES_$(OLT_UNIT)),left)
export OLT_MACRO_CHANNEL = $(or $(OLT_MACRO_CHANNEL_$(OLT_UNIT)),0)

# Clock tree
# The macros have no insertion delay and their clock pins sit behind the halos of the scripted
# macro columns, so a leaf that drives several of them runs long wires with 25 fF at each end.
# One leaf per macro (two pins of a register file) brought the latest macro pin of
# olt_loop_engine 60 ps closer to its flops at BC. The flow's latency balancing, which also
# balances the flops behind the partition's clock gate, stays on.
OLT_CTS_ARGS_olt_loop_engine = -sink_clustering_enable -repair_clock_nets \
                               -macro_clustering_size 2 -macro_clustering_max_diameter 30
export CTS_ARGS = $(OLT_CTS_ARGS_$(OLT_UNIT))

# Timing repair
# Hold is repaired at both corners after clock tree synthesis and global routing, and no
# repair follows the detailed route, which cost internal paths up to 9 ps of hold slack in a
# first run. Repair hold with 20 ps of margin; a wider margin reaches thousands of
# flop-to-flop paths and the resizer's buffer limit.
export TNS_END_PERCENT = 100
# olt_lane_core lost up to 27 ps of hold slack at BC between global and detailed routing, and its
# start refusal check has little of the cycle, so it is repaired with wider margins
OLT_SETUP_MARGIN_olt_lane_core = 40
OLT_HOLD_MARGIN_olt_lane_core = 40
# olt_ctx_shared passes the soft reset on as the lane kill with about 240 ps inside the unit
OLT_SETUP_MARGIN_olt_ctx_shared = 20
export SETUP_SLACK_MARGIN ?= $(or $(OLT_SETUP_MARGIN_$(OLT_UNIT)),0)
export HOLD_SLACK_MARGIN ?= $(or $(OLT_HOLD_MARGIN_$(OLT_UNIT)),20)

# Repair after clock tree synthesis with clk_io at the unit's own new tree, in place of the
# flow's repair at that step, which sees only the table entry of constraint.sdc
export OLT_PNR_DIR = $(OLT_ROOT)/syn/pnr
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(OLT_PNR_DIR)/cts_repair.tcl
export OLT_CTS_MAX_BUFFER_PERCENT ?= 60

# Units whose trees differ most between the corners are repaired with their port delays on the
# clock pin of one of their own flops (syn/pnr/io_reference.tcl), after clock tree synthesis and
# after global routing. olt_lane_core's slow-corner tree was 196 ps deeper than the fast-corner
# mean it was repaired against, which put 7,133 hold buffers on its inputs.
OLT_IO_REFERENCE_UNITS = olt_lane_core olt_ctx_shared olt_loop_engine
ifneq ($(filter $(OLT_UNIT),$(OLT_IO_REFERENCE_UNITS)),)
export OLT_IO_REFERENCE = 1
export PRE_GLOBAL_ROUTE_TCL = $(OLT_PNR_DIR)/grt_reference.tcl
export POST_GLOBAL_ROUTE_TCL = $(OLT_PNR_DIR)/grt_table.tcl
endif
