export PLATFORM = asap7
export DESIGN_NAME = cvt_top
export DESIGN_NICKNAME = cvt

export VERILOG_FILES = $(addprefix $(CVT_ROOT)/,$(shell cat $(CVT_ROOT)/rtl/cvt.f))
export SDC_FILE = $(CVT_ROOT)/syn/cvt_top.sdc

# shared TLB ways and lane RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram_256x128.lib \
  $(LIB_DIR)/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.6

# routing detours cost a few picoseconds of hold at the fast corner, mostly into
# the lane RAM data pins, so hold is repaired with a margin
export HOLD_SLACK_MARGIN = 10
