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
KQ_TOP_UNITS     = reset_tree host_regs reg_xbar mem_port errlog timebase trigger barrier env_host meas stats capture

kq_channel_keep = kq_channel$$$(1) $(foreach u,$(KQ_CHANNEL_UNITS),kq_$(u)$$$(1).u_$(u))

# The register block and weight memory of the readout are kept in the first
# input only. Neither takes a parameter, and the input index of kq_ro_demod
# reaches neither of them, so both inputs build the same logic.
KQ_READOUT_KEEP  = kq_ro_regs$$kq_top.g_readout[0].u_ro_demod.u_regs \
                   kq_weight_mem$$kq_top.g_readout[0].u_ro_demod.u_weight_mem

# The channel alone has interface ports, so it is synthesized inside a wrapper
# with flat ports.
ifeq ($(KQ_TOP),kq_channel)
  export DESIGN_NAME        = kq_channel_syn
  KQ_EXTRA_FILES            = $(KQ_SYN_DIR)/kq_channel_syn.sv
  export SYNTH_KEEP_MODULES = $(call kq_channel_keep,kq_channel_syn.u_channel)
else ifeq ($(KQ_TOP),kq_top)
  export DESIGN_NAME        = kq_top
  KQ_EXTRA_FILES            =
  KQ_TOP_KEEP               = $(foreach i,0 1,kq_ro_demod$$kq_top.g_readout[$(i)].u_ro_demod) \
                              $(KQ_READOUT_KEEP) \
                              $(foreach u,$(KQ_TOP_UNITS),kq_$(u)$$kq_top.u_$(u))
  ifeq ($(KQ_CHANNEL_SHELL),)
    export SYNTH_KEEP_MODULES = $(foreach c,0 1 2 3 4 5 6 7,$(call kq_channel_keep,kq_top.g_channel[$(c)].u_channel)) \
                                $(KQ_TOP_KEEP)
  else
    # The channels are replaced by a port-only shell and kept empty. Slang
    # refuses a black box with interface ports, so the usual black-box option
    # cannot be used.
    export SYNTH_KEEP_MODULES = $(foreach c,0 1 2 3 4 5 6 7,kq_channel$$kq_top.g_channel[$(c)].u_channel) \
                                $(KQ_TOP_KEEP)
  endif
else ifneq ($(filter kq_stats_syn kq_link_syn,$(KQ_TOP)),)
  # Reduced builds of units over the size of a layout unit, each in a wrapper
  # with flat ports (see the layout units below). The link unit is built in
  # full, because only its wrapper turns the interfaces into flat ports.
  export DESIGN_NAME        = $(KQ_TOP)
  KQ_EXTRA_FILES            = $(KQ_SYN_DIR)/$(KQ_TOP).sv
  KQ_UNIT                   = 1
  ifeq ($(KQ_TOP),kq_stats_syn)
    export VERILOG_TOP_PARAMS = NumCountedBits $(KQ_STATS_COUNTED_BITS)
  endif
else
  # Any other module is built flat on its own, for layout or a quick count.
  # A unit with interface ports is cut from the hierarchical netlist instead.
  export DESIGN_NAME        = $(KQ_TOP)
  KQ_EXTRA_FILES            =
  KQ_UNIT                   = 1
  ifneq ($(KQ_UNIT_NETLIST),)
    export SYNTH_NETLIST_FILES = $(KQ_UNIT_NETLIST)
  endif
  # the leaves of kq_top, and the width of each port gate of kq_top
  ifeq ($(KQ_TOP),kq_reset_tree)
    export VERILOG_TOP_PARAMS = Leaves 21
  else ifeq ($(KQ_TOP),kq_gate)
    export VERILOG_TOP_PARAMS = Width 13
  endif
endif

export DESIGN_NICKNAME = $(KQ_TOP)

KQ_RTL_LIST := $(shell sed -e 's://.*$$::' -e '/^[[:space:]]*$$/d' $(KQ_ROOT)/rtl/kq_rtl.f)
ifeq ($(strip $(KQ_RTL_LIST)),)
  $(error file list $(KQ_ROOT)/rtl/kq_rtl.f is missing or empty)
endif

# The macro models stay out because slang would pass their local parameters to
# the Liberty black boxes, which have none.
ifneq ($(KQ_CHANNEL_SHELL),)
  KQ_RTL_LIST := $(filter-out rtl/channel/kq_channel.sv,$(KQ_RTL_LIST))
  KQ_EXTRA_FILES += $(KQ_CHANNEL_SHELL)
endif
export VERILOG_FILES = $(addprefix $(KQ_ROOT)/,$(KQ_RTL_LIST)) $(KQ_EXTRA_FILES)
export SDC_FILE      = $(KQ_SYN_DIR)/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================

export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
ifeq ($(KQ_UNIT),1)
  export SYNTH_HIERARCHICAL    = 0
else
  export SYNTH_HIERARCHICAL    = 1
endif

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

# =============================================================================
# Floorplan, placement and routing
# =============================================================================

# kq_env_host fans the envelope bus out to eight copies, kq_decode takes and
# gives whole instruction words, kq_mem_port drives the write ports of every
# program and envelope memory, and kq_reg_xbar carries the register bus to
# each of its 18 targets (1,824 ports, 175 um of die perimeter). Each has more
# ports than a die at 40 % utilization has pin positions, so their dies are
# sized for their pins. kq_env_strap passes a whole memory line and has the
# same need. kq_cond_mask and kq_gate hold a few dozen cells, which at 40 %
# would leave a core too small for the power grid, so they get a core of 6 by
# 6 um. kq_cond_dac is 128 registers fed straight from its inputs, and each
# needs about six hold buffers, which take more area than the unit itself.
# kq_iir_delay takes 80 of its 160 registers straight from its inputs, so it
# gets the same low utilization.
# kq_errlog needs room for the routes of its event lanes, which congested
# global routing at 40 %.
ifeq ($(KQ_TOP),kq_env_host)
  export DIE_AREA  = 0 0 130 130
  export CORE_AREA = 5 5 125 125
else ifeq ($(KQ_TOP),kq_decode)
  export DIE_AREA  = 0 0 80 80
  export CORE_AREA = 5 5 75 75
else ifeq ($(KQ_TOP),kq_mem_port)
  export DIE_AREA  = 0 0 150 150
  export CORE_AREA = 5 5 145 145
else ifeq ($(KQ_TOP),kq_reg_xbar)
  export DIE_AREA  = 0 0 50 50
  export CORE_AREA = 5 5 45 45
else ifeq ($(KQ_TOP),kq_env_strap)
  export DIE_AREA  = 0 0 20 20
  export CORE_AREA = 2 2 18 18
else ifneq ($(filter kq_cond_mask kq_gate,$(KQ_TOP)),)
  export DIE_AREA  = 0 0 10 10
  export CORE_AREA = 2 2 8 8
else ifneq ($(filter kq_cond_dac kq_iir_delay,$(KQ_TOP)),)
  export CORE_UTILIZATION ?= 15
else ifeq ($(KQ_TOP),kq_prog_fetch)
  # The macro placer turned the pin edges of the two program banks towards
  # each other across a 4 um gap of halo, so the hold buffers of the write data
  # found no rows near the pins. The banks are placed against the side edges
  # with their pins facing a 39 um channel, on a die just large enough for them.
  export DIE_AREA            = 0 0 120 100
  export CORE_AREA           = 3.024 3.24 116.964 96.93
  export MACRO_PLACEMENT_TCL = $(KQ_SYN_DIR)/kq_prog_fetch_macros.tcl
  # The banks cover the side edges, so the ports go to the top and bottom.
  export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
else ifeq ($(KQ_TOP),kq_errlog)
  export CORE_UTILIZATION ?= 30
else
  export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55

# Hold is repaired against a small margin so that BC still passes after the
# final parasitics replace the global-route estimate. The read addresses of
# the record FIFO in kq_capture lose more than that in this step, so the
# margin there is larger.
ifeq ($(KQ_TOP),kq_capture)
  export HOLD_SLACK_MARGIN = 40
else
  export HOLD_SLACK_MARGIN = 10
endif
export SETUP_SLACK_MARGIN = 20

# Hold repair after clock tree synthesis and global routing may add as many
# buffers as it needs.
export PRE_CTS_TCL          = $(KQ_SYN_DIR)/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KQ_SYN_DIR)/pnr_repair.tcl

# =============================================================================
# Layout units
# =============================================================================

# Every unit is laid out on its own and must stay under 40,000 cells. Units
# with flat ports are synthesized from the RTL. Units with interface ports are
# cut from the netlists of make synth, under the name of their module. The
# readout units are cut from the first readout input of the top-level netlist.
KQ_PNR_RTL_UNITS     = kq_sincos kq_qmc kq_fir_leaf kq_iir_feed kq_iir_loop kq_iir_delay \
                       kq_skew kq_ro_nco kq_ddc kq_integrator kq_discriminator kq_charge_sense \
                       kq_ro_schedule kq_ro_stages \
                       kq_stats_syn kq_env_interp kq_env_mix kq_link_syn kq_reset_tree \
                       kq_cond_mask kq_fir_window kq_cond_merge kq_cond_dac kq_env_strap kq_gate
KQ_PNR_CHANNEL_UNITS = kq_prog_fetch kq_decode kq_issue kq_nco kq_env_mem kq_ch_regs
KQ_PNR_TOP_UNITS     = kq_host_regs kq_reg_xbar kq_mem_port kq_errlog kq_timebase \
                       kq_trigger kq_barrier kq_env_host kq_meas kq_capture
KQ_PNR_READOUT_UNITS = kq_ro_regs kq_weight_mem

# Units over the limit, with their synthesized cell counts:
#   kq_cond (414,173) is split into kq_qmc, kq_fir_leaf (eight per channel,
#   35,316 cells each), the units of kq_iir and kq_skew, each synthesized from
#   the RTL.
#   Its own logic is in kq_cond_mask (mask pipeline), kq_fir_window (window
#   registers of one FIR rail, two per channel), kq_cond_merge (Q delay,
#   merged sum, saturation, ring registers and clip counts) and kq_cond_dac
#   (DAC registers).
#   kq_iir (115,538) is split into kq_iir_feed (five of the ten feed-forward
#   products of a section, two per section), kq_iir_loop (state loop of one
#   section) and kq_iir_delay (sample delay), each synthesized from the RTL.
#   kq_ro_demod (80,202) is split into kq_ro_nco, kq_ddc, kq_integrator,
#   kq_discriminator and kq_charge_sense, each synthesized from the RTL, and
#   kq_ro_regs and kq_weight_mem, cut from the top-level netlist. The logic
#   around them is held in kq_ro_schedule (reset count, window schedule,
#   settings and error events) and kq_ro_stages (sample marks, stage settings,
#   capture index and result), each synthesized from the RTL.
#   kq_stats (79,496) is laid out as kq_stats_syn, with counters and sums for
#   the lower KQ_STATS_COUNTED_BITS result bits only (34,416 cells at 8).
#   kq_env (42,589) is split into kq_env_interp and kq_env_mix, each
#   synthesized from the RTL.
#
# The logic that kq_channel, kq_env and kq_top hold outside their units is in
# kq_env_strap (the strap that silences all envelope copies but that of
# channel 0) and kq_gate. kq_gate is laid out at 13 bits, the width of each
# of the two AXI port gates of kq_top. kq_env holds one bit of it, the run
# state of the envelope.

KQ_STATS_COUNTED_BITS = 8

# Peak memory of each layout in GB, the measured peak rounded up with about
# 10 % to spare, so that make pnr can run units side by side within the
# machine's memory (syn/pnr.sh). Units not listed take the default.
# kq_iir_feed and kq_iir_loop have not been laid out yet, and take the peak of
# units of about their size.
KQ_PNR_PEAK_GB = kq_env_mem:19 kq_mem_port:17 kq_stats_syn:17 kq_errlog:13 \
                 kq_fir_leaf:13 kq_qmc:12 kq_capture:12 kq_nco:12 kq_charge_sense:11 \
                 kq_iir_loop:10 kq_env_mix:10 kq_env_host:10 kq_iir_feed:8 kq_env_interp:8 \
                 kq_ddc:8 kq_issue:8 kq_prog_fetch:7 kq_link_syn:7 kq_ro_nco:7 \
                 kq_meas:7 kq_discriminator:6 kq_ch_regs:6 kq_timebase:6 \
                 kq_decode:5 kq_weight_mem:5 kq_barrier:4 kq_skew:4 kq_ro_regs:4 \
                 kq_trigger:3 kq_host_regs:3
KQ_PNR_PEAK_DEFAULT_GB = 2

# The release list. kq_sincos, a part of kq_nco, is kept as the quick check of
# the flow.
KQ_PNR_UNITS = $(filter-out kq_sincos,$(KQ_PNR_RTL_UNITS)) $(KQ_PNR_CHANNEL_UNITS) \
               $(KQ_PNR_TOP_UNITS) $(KQ_PNR_READOUT_UNITS)
