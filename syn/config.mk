# ============================================================================
# config.mk : ORFS synthesis settings for both builds
# ============================================================================

# Build and top module
# LBP_BUILD selects the file list (small or large). LBP_TOP is lbp_top for
# the whole design or one unit module for a unit-by-unit run. LBP_REPO is
# the repository root, set by syn/run_synth.sh.
ifeq ($(LBP_REPO),)
  $(error LBP_REPO is not set)
endif
LBP_BUILD ?= small
LBP_TOP   ?= lbp_top

export PLATFORM         = asap7
export DESIGN_NAME      = $(LBP_TOP)
export DESIGN_NICKNAME  = lbp_$(LBP_BUILD)_$(LBP_TOP)

# Sources
LBP_FILE_LIST           = $(LBP_REPO)/rtl/lbp_$(LBP_BUILD).f
export VERILOG_FILES   := $(addprefix $(LBP_REPO)/,$(shell grep -E '\.v$$' $(LBP_FILE_LIST))) \
                          $(sort $(wildcard $(LBP_REPO)/rtl/common/macro_models/*.v))
export VERILOG_INCLUDE_DIRS = $(LBP_REPO)/rtl/include $(LBP_REPO)/rtl/include/$(LBP_BUILD)
export VERILOG_DEFINES  = -D LBP_SYNTH_MACROS
export SDC_FILE         = $(LBP_REPO)/syn/constraint.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Hierarchy
# The unit modules are kept, so the report has one figure per unit. Inside
# a unit only the repeated posterior modules below stay as hierarchy. The
# slang front end makes a module of every instance, and share_modules.tcl
# merges the identical copies of each into one, so Yosys maps one plane of
# 32 posterior banks instead of 256 banks. Everything else is flattened.
# A net that enters many kept instances reaches ABC as one output, which
# it never buffers, so only modules whose shared inputs fan out to a few
# instances are kept. The banks of a plane are flattened for this reason.
LBP_UNITS = host loader ctx_store ingest sched edge_mem vpu cnp_array \
            synd_check leg_ctrl sol_select commit osd
ifeq ($(LBP_TOP),lbp_top)
  export SYNTH_KEEP_MODULES = $(foreach u,$(LBP_UNITS),lbp_$(u)$$lbp_top.u_$(u))
endif
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export LBP_SHARED_MODULES = lbp_vpu_plane lbp_vpu_rx_slot lbp_vpu_wx_bank
export SYNTH_CANONICALIZE_TCL = $(LBP_REPO)/syn/share_modules.tcl
export ADDER_MAP_FILE     =

# Submodule tops
# A module run as its own top takes its parameter defaults. lbp_vpu has one
# OUT queue per plane, one message a lane wide (LBP_LANES x 8 bits), so the
# queue's run gets that width here.
LBP_QUEUE_WIDTH_small   = 64
LBP_QUEUE_WIDTH_reduced = 64
LBP_QUEUE_WIDTH_large   = 256
ifeq ($(LBP_TOP),lbp_vpu_out_queue)
  export VERILOG_TOP_PARAMS = WIDTH $(LBP_QUEUE_WIDTH_$(LBP_BUILD)) DEPTH 64 ADDR_W 6
endif

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
# Every macro that the RAM wrappers can choose is listed, so any build and
# any unit top links.
LBP_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 \
             fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach m,$(LBP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(LBP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# syn/run_pnr.sh sets LBP_FLOW to pnr. Synthesis is the same as in a
# make synth run, and only the settings below change.
ifeq ($(LBP_FLOW),pnr)
  # The flow writes the evaluated SDC once, after synthesis, and every
  # later step reads that copy. The reset paths are therefore switched on
  # for the whole layout run, and repair_design buffers the reset tree
  # before the first timing repair after placement.
  export LBP_TIME_RESETS = 1

  # A hold margin of 20 ps covers the change from the global-route
  # parasitics that the repair sees to the extracted ones of the final
  # report. The slow corner is the setup corner and the fast one the
  # hold corner, and both are repaired together.
  export HOLD_SLACK_MARGIN  = 20
  export SETUP_SLACK_MARGIN = 0

  # Sign-off figures per corner, read by syn/pnr_report.py
  export POST_FINAL_REPORT_TCL = $(LBP_REPO)/syn/pnr_signoff.tcl

  # A unit run with a register times its port delays from the clock pin of
  # one of its own flip-flops (constraint.sdc). In the whole design a
  # unit's inputs come from flip-flops of other units on the same clock
  # tree, and its outputs go to such flip-flops, so launch and capture
  # across a port both sit at the tree's insertion delay. Timed from the clock port, an input
  # path would be launched that delay (about 220 ps at WC) too early, which
  # is optimistic for setup and pessimistic for hold, and an output path
  # the reverse. From the clock port, the hold repair of the OUT queue,
  # lbp_cnp_array, lbp_commit, lbp_edge_mem and lbp_ingest runs out of
  # buffers (RSZ-0060).
  export LBP_PORT_REFERENCE = 1

  # lbp_commit has 4,447 port bits and about 2,000 um2 of cells. At 40%
  # utilization its die has room for about 3,000 pins at the placer's
  # spacing of two M4 or M5 tracks (PPL-0024), so its core is sized for
  # 10% instead. In the whole design these ports are wires between units.
  ifeq ($(LBP_TOP),lbp_commit)
    export CORE_UTILIZATION = 10
  endif

  # lbp_osd_eliminate has 4,295 port bits and lbp_osd_solve 4,316, for
  # about 2,700 and 1,500 um2 of cells. At 40% utilization their dies have
  # room for 3,472 and 2,564 pins (PPL-0024), so their cores are sized for
  # 20% and 10%. In lbp_osd these ports are the wires of the basis.
  ifeq ($(LBP_TOP),lbp_osd_eliminate)
    export CORE_UTILIZATION = 20
  endif
  ifeq ($(LBP_TOP),lbp_osd_solve)
    export CORE_UTILIZATION = 10
  endif

  # One plane's OUT queue in the small build is one 64 x 64 register file,
  # 28 um tall, and about 350 um2 of cells. At 40% its core is 29 um square,
  # too small for the tile and its halo (MPL-0006), so the core is sized for
  # 20%.
  ifeq ($(LBP_TOP),lbp_vpu_out_queue)
    export CORE_UTILIZATION = 20
  endif

  # The 24 register-file macros of lbp_edge_mem are placed side by side.
  # With a 2 um halo the gaps between them are rows too short for tap
  # cells, and detailed placement fails there (DPL-0036). An 8 um
  # horizontal halo keeps every gap at 16 um or more. The halos then take
  # about 22,000 um2, more than the 40% core has room for beside the cells
  # (MPL-0065 with a 15 um halo), so the core is sized for 30%.
  ifeq ($(LBP_TOP),lbp_edge_mem)
    export MACRO_PLACE_HALO = 8 2
    export CORE_UTILIZATION = 30
  endif

  # lbp_ctx_store has 199 macros (96 RAMs of 256 x 32 and 103 register
  # files of 32 x 46). With a 2 um halo the power grid cannot strap the
  # 1 um channel left between two of them (PDN-0179). A 3 um halo keeps
  # every channel wide enough, and the core is sized for 25% to hold the
  # halos. The register files drive 4,672 output ports straight from their
  # read data. Left to the macro placer they form two columns at one edge,
  # whose pins crowd that edge and fail global routing, so they are placed
  # in rows along the bottom and top by ctx_store_macros.tcl, and the pins
  # use two layers on each edge.
  ifeq ($(LBP_TOP),lbp_ctx_store)
    export MACRO_PLACE_HALO    = 3 3
    export CORE_UTILIZATION    = 25
    export MACRO_PLACEMENT_TCL = $(LBP_REPO)/syn/ctx_store_macros.tcl
    export IO_PLACER_H         = M4 M6
    export IO_PLACER_V         = M5 M7
  endif
endif
