# called by make synth with IRZ_TOP, IRZ_VERILOG_FILES and IRZ_ROOT set
export PLATFORM = asap7
export DESIGN_NAME = $(IRZ_TOP)
export DESIGN_NICKNAME = $(IRZ_TOP)
export VERILOG_FILES = $(IRZ_VERILOG_FILES)
export SDC_FILE = $(IRZ_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DIRZ_MACROS
# the reset loops of the b cache tags exceed read_slang's default unroll tally, as in make elab
export SYNTH_SLANG_ARGS = --unroll-limit=65536

# modules above the platform's keep size are mapped one by one, because abc on a whole read engine
# or accumulator runs for more than half an hour
export SYNTH_HIERARCHICAL = 1

# the light abc script is used for the same reason, and as it maps for area, slack can come out
# lower than with the speed script
export ABC_AREA = 1

# macros used by the ram wrappers
IRZ_MACRO_NAMES = fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
                  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
IRZ_MACRO_LIBS = $(foreach m,$(IRZ_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# child units laid out before their parent (IRZ_BLOCK_* are set by make pnr)
export ADDITIONAL_LEFS = $(foreach m,$(IRZ_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef) $(IRZ_BLOCK_LEFS)
export ADDITIONAL_LIBS = $(IRZ_MACRO_LIBS)
export ADDITIONAL_GDS = $(IRZ_BLOCK_GDS)
export IRZ_BLOCK_WC_LIBS
export SYNTH_CANONICALIZE_TCL = $(if $(IRZ_BLOCK_WC_LIBS),$(IRZ_ROOT)/syn/block_cells.tcl)

# timing at the slow corner, hold also checked at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(IRZ_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(IRZ_MACRO_LIBS) $(IRZ_BLOCK_BC_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=
