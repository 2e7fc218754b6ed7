# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7 synthesis
# =============================================================================

KQ_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
KQ_ROOT    ?= $(abspath $(KQ_SYN_DIR)/..)
KQ_TOP     ?= kq_top

# =============================================================================
# Design
# =============================================================================

export PLATFORM = asap7

# Each channel stays one module, and so do its units and the units of the top
# level, so that cells can be counted per unit. Slang names every instance of a
# module after its path, so the kept modules are listed by their full names.
KQ_CHANNEL_UNITS = prog_fetch decode issue nco env_mem env cond ch_regs
KQ_TOP_UNITS     = host_regs reg_xbar mem_port errlog timebase trigger barrier env_host meas

kq_channel_keep = kq_channel$$$(1) $(foreach u,$(KQ_CHANNEL_UNITS),kq_$(u)$$$(1).u_$(u))

# The channel alone has interface ports, so it is synthesized inside a wrapper
# with flat ports.
ifeq ($(KQ_TOP),kq_channel)
  export DESIGN_NAME        = kq_channel_syn
  KQ_EXTRA_FILES            = $(KQ_SYN_DIR)/kq_channel_syn.sv
  export SYNTH_KEEP_MODULES = $(call kq_channel_keep,kq_channel_syn.u_channel)
else ifeq ($(KQ_TOP),kq_top)
  export DESIGN_NAME        = kq_top
  KQ_EXTRA_FILES            =
  export SYNTH_KEEP_MODULES = $(foreach c,0 1 2 3 4 5 6 7,$(call kq_channel_keep,kq_top.g_channel[$(c)].u_channel)) \
                              $(foreach i,0 1,kq_ro_demod$$kq_top.g_readout[$(i)].u_ro_demod) \
                              $(foreach u,$(KQ_TOP_UNITS),kq_$(u)$$kq_top.u_$(u))
else
  $(error KQ_TOP must be kq_top or kq_channel, not $(KQ_TOP))
endif

export DESIGN_NICKNAME = $(KQ_TOP)

KQ_RTL_LIST := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' $(KQ_ROOT)/rtl/kq_rtl.f)
ifeq ($(strip $(KQ_RTL_LIST)),)
  $(error file list $(KQ_ROOT)/rtl/kq_rtl.f is missing or empty)
endif

# The macro models stay out because slang would pass their local parameters to
# the Liberty black boxes, which have none.
export VERILOG_FILES = $(addprefix $(KQ_ROOT)/,$(KQ_RTL_LIST)) $(KQ_EXTRA_FILES)
export SDC_FILE      = $(KQ_SYN_DIR)/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1

# Only the modules listed above are kept, everything else is flattened.
export SYNTH_MINIMUM_KEEP_SIZE = 100000000

# The sine tables (256 x 60 per lane) are constant case tables that Yosys
# turns into ROMs before the size check and maps to logic afterwards. The limit
# is raised to their size, and the RAM wrappers refuse flop arrays over 4,096
# bits on their own.
export SYNTH_MEMORY_MAX_BITS   = 15360

# The platform adder map is left out on purpose.
export ADDER_MAP_FILE :=

# =============================================================================
# Macros and corners
# =============================================================================

KQ_MACROS = fakeram7_256x256 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(KQ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
