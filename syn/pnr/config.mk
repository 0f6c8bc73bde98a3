# Layout of one Shadbush-CC unit in the stock ASAP7 flow
# The make include sets PNR_UNIT, PNR_TOP, PNR_NETLIST and PNR_ROOT.

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/pnr/constraints.sdc

# Corners
# Setup and hold are both signed off at WC (SS, 0.63 V, 100 C) and at BC
# (FF, 0.77 V, 25 C). Repair sees both corners.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros behind the RAM wrappers
# The fakeram and fakeregfile views have one timing corner, which is used at
# both corners. Units without macros list them too, since extra views are
# harmless.
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Floorplan
# The units are laid out alone, so every port becomes a pin on the edge. Pins
# take every track, and the units with the most pins per cell area get a
# sparser core, so that the edge is long enough for them.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Pin layers, M4 and M5 from the platform unless a unit lists its own. The
# front end's grant select reaches the S1 register of every data bit, which
# sits by its pins, so its paths grow with the die. Its pins take M6 and M7
# as well, which hold 1.75 times as many pins on an edge, and its die is
# 0.58 times as wide.
PNR_PIN_LAYERS_H_qpc_front = M4 M6
PNR_PIN_LAYERS_V_qpc_front = M5 M7

# The reduced QPC engine had its 55,644 pins on M4 and M5 at e608dee, where
# they took 87% of the 63,724 slots of a 766 um die, and global routing ran
# out of tracks along the left edge. With M6 and M7 as well the die can be
# smaller and still leave a third of the slots free.
PNR_PIN_LAYERS_H_qpc = M4 M6
PNR_PIN_LAYERS_V_qpc = M5 M7
ifneq ($(PNR_PIN_LAYERS_H_$(PNR_UNIT)),)
export IO_PLACER_H = $(PNR_PIN_LAYERS_H_$(PNR_UNIT))
export IO_PLACER_V = $(PNR_PIN_LAYERS_V_$(PNR_UNIT))
endif

# Pin regions of the front end
# At 71f633a its worst paths ran from the arbitration inputs in one corner
# of the die out to the op and index fields of the granted request, spread
# around the edge, and from the range check on across the die to the mask
# outputs (-561 ps at WC). qpc_front_pins.tcl puts the narrow ports and the
# requests' control fields in the middle of the top edge. The mask bits were
# grouped beside them until the S1 registers moved into the front end.
PNR_PIN_TCL_qpc_front = $(PNR_ROOT)/syn/pnr/qpc_front_pins.tcl

# Pin region of the tag pipeline
# At 83d1f4b it routed clean but missed setup at WC by 426.4 ps, worst on
# the port path from the install line through the bank pick to the bank
# reads (doc/timing.rst, Place and route). qpc_tag_pins.tcl puts the
# install, probe, bank read and S3 command ports in the middle of the top
# edge. That run, at 06a1b97, routed clean and missed by 499.6 ps at WC.
# Two wider groups were tried after it, every port that meets the S3
# resolution in the middle (983073d) and the install's ports above the way
# states as well (6d42ae7). Each had more congestion in the band left of
# the tag RAM, and the second failed global routing, so the pins are back
# to the group of 06a1b97, the last that routed.
PNR_PIN_TCL_qpc_tag = $(PNR_ROOT)/syn/pnr/qpc_tag_pins.tcl

# Pin regions of the reduced QPC engine
# The placer had spread bit k of the requests and responses around the edge,
# so the grant select of each bit gathered it from across the die (req_i to
# u_tag_pipe.s1_data_q, -1,041.6 ps at WC after the clock tree at e608dee).
# qpc_pins.tcl gives each line byte of every request, unlock request and
# response one region, in byte order around the edge, and keeps the control
# fields and narrow ports in the middle of the top edge.
PNR_PIN_TCL_qpc = $(PNR_ROOT)/syn/pnr/qpc_pins.tcl
ifneq ($(PNR_PIN_TCL_$(PNR_UNIT)),)
export PRE_IO_PLACEMENT_TCL = $(PNR_PIN_TCL_$(PNR_UNIT))
endif

# Core utilization in percent
PNR_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),40)
PNR_UTILIZATION_axi = 15

# The engines with 63 macros, once their maintenance outputs were connected,
# were short of routing room at 40%. CQC left global routing with 35,690
# overflows, most of them across the strip of array macros at the left edge
# of the die, and MPT's detailed routing still had 51 violations after 25
# minutes. A larger core gives the wires more tracks.
PNR_UTILIZATION_cqc  = 30
PNR_UTILIZATION_srqc = 30
PNR_UTILIZATION_mpt  = 30

# The QPC units and MTT's outstanding manager at release size. The QPC front
# end is almost all port muxes, with 40,052 pins on 2,564 um2 of cells, so its
# core is sized for the edge alone. The others are sized for their register
# files and the 10 um halos. MTT's outstanding manager takes the setting of
# the QPC one, with 17 register files against 68 and a quarter of the line
# width on its ports. The tag pipeline is sized from its macros (below).
PNR_UTILIZATION_qpc_front  = 2.4
PNR_UTILIZATION_qpc_router = 12
PNR_UTILIZATION_qpc_dwq    = 10
PNR_UTILIZATION_qpc_wb     = 10
PNR_UTILIZATION_qpc_retry  = 15
PNR_UTILIZATION_qpc_mshr   = 20
PNR_UTILIZATION_mtt_mshr   = 20

# Floorplan of the QPC tag pipeline
# Its 72 fakerams and 8 register files are placed by qpc_tag_macros.tcl: nine
# columns, one per 256-bit slice of the coded line, each with a channel that
# row 0 and row 1 of all four banks face, and a band between the lower and
# upper two banks for the tag RAM and the pipeline. The die is sized from
# that arrangement. Across, nine columns of two 33.25 um macros and a 27 um
# channel with 3.7 um between columns (871.1 um), and about 22 um on each
# side for cells and pins. Up, four banks of 84 um, 3.6 um between the two
# banks of a half and a 120 um band (463.2 um), and about 22 um top and
# bottom. The core is 2.16 um inside the die. Its edge of 2,860 um has 59,460
# pin slots on M4 and M5 for the 34,052 pins.
#
# The band holds the tag pipeline and its way states as well as the tag RAM.
# At 70 um global routing of 211fbcc failed, with 12.6% of the die above what
# detailed routing can fill and 154% at the bottom of the band left of the
# tag RAM. With 120 um (f3799b0, same RTL) it passed, with 1.1% of the die
# above 100% and 108% at the tightest spot, again in the band, and detailed
# routing ended with no violation.
PNR_DIE_AREA_qpc_tag  = 0 0 918.54 511.38
PNR_CORE_AREA_qpc_tag = 2.16 2.16 916.38 509.22
PNR_MACRO_TCL_qpc_tag = $(PNR_ROOT)/syn/pnr/qpc_tag_macros.tcl

# Floorplan of the reduced QPC engine
# The die is sized for the pins on four layers at 62% of their 90,180
# slots, with the cells and macros at 36% of the core. With the macros in a
# fence, global routing on this die overflowed over 44% of it, and on the
# 766 um die of e608dee over 30%, because every line bit ran from its byte
# region on the edge to RAMs kept together in the middle. With the ring of
# qpc_macros.tcl, global routing of the placed cells overflowed by 8,561
# tracks, over 0.7% of the die.
PNR_DIE_AREA_qpc  = 0 0 620.00 620.00
PNR_CORE_AREA_qpc = 2.16 2.16 617.84 617.84

ifneq ($(PNR_DIE_AREA_$(PNR_UNIT)),)
export DIE_AREA  = $(PNR_DIE_AREA_$(PNR_UNIT))
export CORE_AREA = $(PNR_CORE_AREA_$(PNR_UNIT))
else
export CORE_UTILIZATION ?= $(PNR_UTILIZATION)
endif
# The tag pipeline's macros keep 6 um clear beside their pin edges and 2 um
# above and below, where they have no pins. With the stock 10 um on every
# side, the cells had 7 um of each 27 um channel, and global placement packed
# 900 to 1,800 um2 of them into each of those 2,400 um2 strips.
PNR_MACRO_HALO_qpc_tag = 6 2

# The tag pipeline's rows stop 3 um from a macro's side, where the platform
# stops them at 2 um. Each pair of tag RAM register files has a 4.88 um gap
# behind it, and with 2 um taken from both sides the tap step left a row
# 0.88 um long there, with end caps and no tap. The macro script kept cells
# out of those gaps with a blockage, and detailed placement then refused the
# 756 end caps under it. With 3 um the gaps keep no row. What the rows lose
# at each macro side lies inside the 6 um halos.
PNR_MACRO_ROWS_HALO_X_qpc_tag = 3

# The ring of the reduced QPC engine keeps 4.72 um between two register
# files side by side, which keeps no row for the same reason.
PNR_MACRO_ROWS_HALO_X_qpc = 3
ifneq ($(PNR_MACRO_ROWS_HALO_X_$(PNR_UNIT)),)
export MACRO_ROWS_HALO_X = $(PNR_MACRO_ROWS_HALO_X_$(PNR_UNIT))
endif

export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= $(or $(PNR_MACRO_HALO_$(PNR_UNIT)),10 10)

# Register files of MTT's outstanding manager
# The unit's 17 register files are placed by script, one row per RAM in the
# middle of the core, with their pins facing the logic. The macro placer had
# set them along the die edge, and the router left violations at their pins.
# The script also keeps every pin edge off the M5 tracks, because in a grid
# at a 32 um pitch five of the six files whose pins a track crossed kept 304
# to 349 violations each, and the other eleven 0 to 11. The macro placer then
# finds every macro fixed.
PNR_MACRO_TCL_mtt_mshr = $(PNR_ROOT)/syn/pnr/mtt_mshr_macros.tcl

# Macros of the reduced QPC engine
# With the macro placer inside a fence, the line RAMs sat in blocks by unit,
# so every bit went from its pins into the die and out again. qpc_macros.tcl
# puts column c of each 46-bit wide RAM (the response router's three banks,
# both write queue RAMs, the write-back data and both payload RAMs) beside
# the pins of line bits 46c to 46c + 45, in a ring 40 um inside the core, and
# the nine array columns in a ring of blocks inside it, in the same order.
PNR_MACRO_TCL_qpc = $(PNR_ROOT)/syn/pnr/qpc_macros.tcl

ifneq ($(PNR_MACRO_TCL_$(PNR_UNIT)),)
export MACRO_PLACEMENT_TCL = $(PNR_MACRO_TCL_$(PNR_UNIT))
endif

# The platform has no GDS of the register files, so they stay empty in the
# merged GDS like the fakerams
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Repair
# The final parasitics come from extraction after routing and differ a little
# from the estimates that repair works on, so repair aims 20 ps past zero.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN  ?= $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),20)

# The QPC response router and write-back buffer ended 1.8 ps and 14.6 ps
# short of hold at WC with the 20 ps aim, on the wires from their macros, so
# their repair aims further.
PNR_HOLD_MARGIN_qpc_router = 40
PNR_HOLD_MARGIN_qpc_wb     = 50

# The tag pipeline ended 5.4 ps short of hold at BC at 06a1b97 with the
# 20 ps aim, from the S5 error flags (s5_single_q) to ecc_data_single_o,
# whose register sees the clock 70 ps before the reference pin does. Aims
# of 40 ps (983073d) and 30 ps (6d42ae7) inserted 38,205 and 37,076 hold
# buffers after the clock tree, against 25,464 with 20 ps, and both runs
# were more congested, so the tag pipeline keeps the 20 ps aim and that
# hold miss is open.

# Sign-off figures, written to signoff.rpt at the end of the final report
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/signoff.tcl
