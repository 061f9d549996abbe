# The full design is over 40,000 cells, and make pnr lays it out unit by unit. Each unit below the
# top is its own DESIGN_NAME with this config and the same SDC, and has one clock port, i_clk. The
# lane backend is laid out whole, because its three units gate their own clocks from that port and one
# clock-tree synthesis must balance the engine's flops against the peel unit's RAM registers. The
# other units take a gated clock from the top or the decode lane. The top and the decode lane add
# only clock gates, port gating and wiring and are not laid out on their own. make synth always takes
# rk_scd_top whole.

# UNIT SETTINGS
# The macro-heavy units need room around their macros for the clock leaves and the hold buffers at
# the macro pins. These are the settings of their last layouts, and a command line still overrides
# them.
# The lane backend's macros sit in a grid. Its rows stop 2 um from a macro while the macros keep
# 14 um apart, so that each macro's clock leaf and hold buffers can sit in the channel beside its
# pins. With rows cut at the placement halo the channels held no rows, and the leaves drove long
# wires into the grid from outside.
# Its macros' clock leaves came 300 to 500 ps after the flops that write them, because one leaf
# buffer drove a long wire to its macros. Four macros to a leaf with a buffer every 50 um gave the
# smallest spread of the settings tried on one placement (make pnr, clock-tree step alone).
ifeq ($(DESIGN_NAME),rk_lane_backend)
export CORE_UTILIZATION ?= 25
export MACRO_PLACE_HALO ?= 7 7
export MACRO_ROWS_HALO ?= 2 2
export CTS_MACRO_CLUSTER_SIZE ?= 4
export CTS_BUF_DISTANCE ?= 50
export REPAIR_BUFFER_PERCENT ?= 40
# Its inputs from the predecoder reach engine flops clocked up to 60 ps after its reference, and the
# extracted wires of those paths used up the 20 ps hold margin.
export HOLD_SLACK_MARGIN ?= 40
endif
ifeq ($(DESIGN_NAME),rk_predecoder)
export CORE_UTILIZATION ?= 25
export MACRO_PLACE_HALO ?= 5 5
endif

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= rk_scd_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export RK_FILE_LIST ?= $(RK_ROOT)/rtl/rk_scd.f
export VERILOG_FILES = $(addprefix $(RK_ROOT)/,$(shell grep -v '^[[:space:]]*$$' $(RK_FILE_LIST)))
export VERILOG_DEFINES = -D RK_ASAP7_CELLS
export SDC_FILE = $(RK_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The memory check counts the ingress lattice mask table (16 x 512 constant bits) as a memory, and
# the limit is raised to 8,192 bits for it. RAM arrays above 4,096 bits never reach this check
# because the RAM wrappers map them to macros.
export SYNTH_MEMORY_MAX_BITS = 8192

# Adders are left to abc
export ADDER_MAP_FILE =

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(LIB_DIR)/fakeram7_256x32.lib
export MACRO_PLACE_HALO ?= 2 2

# Rows start where the placement halo ends. With the platform's 2 um, a macro placed against the core
# edge leaves a sliver of rows beyond its halo that no power strap crosses, and the final power-grid
# check fails on it.
export MACRO_ROWS_HALO ?= $(MACRO_PLACE_HALO)
export MACRO_ROWS_HALO_X = $(word 1,$(MACRO_ROWS_HALO))
export MACRO_ROWS_HALO_Y = $(word 2,$(MACRO_ROWS_HALO))

# The fake macros have no layout and their GDS cells stay empty.
export GDS_ALLOW_EMPTY = fake.*

# CLOCK TREE
# OpenROAD clusters up to four macros under one leaf buffer by default. Where macros sit behind a
# gated clock among many flops (the lane units), their leaves arrive late against the flops that
# write them, and hold repair at the macro data pins runs out of buffers. A run can give each macro
# fewer neighbours with CTS_MACRO_CLUSTER_SIZE, keep a leaf's macros within CTS_MACRO_DIAMETER um of
# each other, and buffer long tree wires every CTS_BUF_DISTANCE um. One macro to a leaf crashes the
# installed clock-tree synthesis.
export CTS_MACRO_CLUSTER_SIZE ?= 4
export CTS_MACRO_DIAMETER ?=
export CTS_BUF_DISTANCE ?=
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size $(CTS_MACRO_CLUSTER_SIZE) \
                  $(if $(CTS_MACRO_DIAMETER),-macro_clustering_max_diameter $(CTS_MACRO_DIAMETER)) -obstruction_aware \
                  $(if $(CTS_BUF_DISTANCE),-distance_between_buffers $(CTS_BUF_DISTANCE))
export REPAIR_BUFFER_PERCENT ?= 20
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_repair.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Timing repair at floorplan can only resize, and it stalls on the RAM write-mask nets that fan out
# to every macro of a RAM. We remove the abc buffers instead and leave those nets to placement,
# which buffers them before the first timing repair.
export REMOVE_ABC_BUFFERS = 1
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# TIMING REPAIR
# Hold is repaired on estimated parasitics and signed off on extracted ones. A 20 ps margin covers
# the difference.
export HOLD_SLACK_MARGIN ?= 20
