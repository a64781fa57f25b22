# ============================================================================
# config.mk : OpenROAD flow configuration for chb_top on ASAP7
# ============================================================================

export PLATFORM            = asap7
export DESIGN_NAME         = chb_top
export DESIGN_NICKNAME     = chambal

export VERILOG_FILES       = $(addprefix $(CHB_ROOT)/,$(shell grep -v '^\s*$$' $(CHB_ROOT)/rtl/chb.f))
export VERILOG_DEFINES     = -D CHB_CLOCK_GATE_CELL -D CHB_ADDER_CELL -D OPENROAD_CLKGATE -D CHB_RAM_MACRO
export SDC_FILE            = $(CHB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      :=
export SYNTH_HIERARCHICAL  = 0
export SYNTH_MINIMUM_KEEP_SIZE = 100

# Plain adders instead of the flow's default parallel-prefix map, because the
# block is far from its clock and cell count is the figure of merit
export SYNTH_OPERATIONS_ARGS = -booth

# Register files of chb_ram_1r1w
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS     = $(LIB_DIR)/fakeregfile_32x46.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair after clock tree synthesis aborts on the hand-placed full adder
# cells (ODB-1200 on an output pin of a two-output cell), so hold is repaired
# after global routing only
export SKIP_CTS_REPAIR_TIMING = 1

# Hold buffers on the input paths (about 2,400 at the last run) are added
# after global routing, so the core is left room for them and the router
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55

# No hold repair follows detailed routing, so the repair after global routing
# overfixes by a few picoseconds to absorb the change in extracted wires
export HOLD_SLACK_MARGIN   = 15
