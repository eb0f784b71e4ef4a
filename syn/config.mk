# one config for every unit; the Makefile sets DSC_UNIT, DSC_FILES and DSC_PARAMS
export PLATFORM = asap7
export DESIGN_NAME = $(DSC_UNIT)
export DESIGN_NICKNAME = $(DSC_UNIT)

export VERILOG_FILES = $(DSC_FILES)
export VERILOG_INCLUDE_DIRS = $(DSC_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(DSC_PARAMS)
export SDC_FILE = $(DSC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60

# dsc_ctrl carries the committed configuration set to every unit, 4,511 ports at 16/256,
# which is more than the die of 50 % utilization has pin places for at two tracks apart
ifeq ($(DSC_UNIT),dsc_ctrl)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The constant tables (skew taps, twiddles, sines) and the register delay
# lines (a register array of 76,800 bits in dsc_adapt in dsc_top at 16/256) are
# collected by yosys as memories and mapped to logic and flip-flops. The limit
# is raised above the largest of them because the check otherwise refuses them
# as if they were RAM.
export SYNTH_MEMORY_MAX_BITS = 131072

# Area is the figure of merit of this block, so cells are mapped for area.
# The slack after synthesis is then on the safe side of the speed mapping.
export ABC_AREA = 1
