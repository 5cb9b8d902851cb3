# ============================================================================
# config.mk
# OpenROAD flow settings for both builds
# ============================================================================

GSF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GSF_BUILD ?= small
GSF_UNIT  ?=

# File lists are read recursively, dropping options and include folders
gsf_file_list = $(foreach item,$(filter-out -f +incdir+%,$(shell cat $(GSF_ROOT)/$(1))),$(if $(filter %.f,$(item)),$(call gsf_file_list,$(item)),$(GSF_ROOT)/$(item)))

# ----------------------------------------------------------------------------
# Build parameters
# ----------------------------------------------------------------------------
GSF_NODES_small      = 16
GSF_NODES_large      = 64
GSF_CLASSES_small    = 4
GSF_CLASSES_large    = 8
GSF_LINKS_small      = 4
GSF_LINKS_large      = 6
GSF_IBUF_CELLS_small = 1024
GSF_IBUF_CELLS_large = 2048
GSF_EBUF_CELLS_small = 1024
GSF_EBUF_CELLS_large = 2048

# Parameters each unit top takes from its build
GSF_UNIT_PARAMS_seg        = NODES CLASSES IBUF_CELLS
GSF_UNIT_PARAMS_voq_mgr    = NODES CLASSES LINKS IBUF_CELLS
GSF_UNIT_PARAMS_credit_tbl = NODES CLASSES
GSF_UNIT_PARAMS_tx_sched   = NODES CLASSES
GSF_UNIT_PARAMS_spray      = NODES LINKS
GSF_UNIT_PARAMS_ibuf_arb   = LINKS IBUF_CELLS
GSF_UNIT_PARAMS_replay_ram = LINKS
GSF_UNIT_PARAMS_link_tx    =
GSF_UNIT_PARAMS_link_rx    = NODES
GSF_UNIT_PARAMS_ebuf_arb   = LINKS EBUF_CELLS
GSF_UNIT_PARAMS_reseq      = NODES CLASSES LINKS
GSF_UNIT_PARAMS_reasm      = NODES CLASSES LINKS EBUF_CELLS
GSF_UNIT_PARAMS_egr_sched  = NODES CLASSES EBUF_CELLS
GSF_UNIT_PARAMS_peer_ctl   = NODES CLASSES LINKS
GSF_UNIT_PARAMS_regs       = NODES CLASSES LINKS IBUF_CELLS EBUF_CELLS

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM = ihp-sg13g2

ifeq ($(GSF_UNIT),)
export DESIGN_NAME     = gsf_top_$(GSF_BUILD)
export DESIGN_NICKNAME = gsf_$(GSF_BUILD)
export VERILOG_FILES   = $(call gsf_file_list,rtl/gsf_$(GSF_BUILD).f)
else
export DESIGN_NAME        = gsf_$(GSF_UNIT)
export DESIGN_NICKNAME    = gsf_$(GSF_UNIT)_$(GSF_BUILD)
export VERILOG_FILES      = $(call gsf_file_list,rtl/gsf_units.f)
export VERILOG_TOP_PARAMS = $(foreach name,$(GSF_UNIT_PARAMS_$(GSF_UNIT)),$(name) $(GSF_$(name)_$(GSF_BUILD)))
export GSF_UNIT
endif

export VERILOG_INCLUDE_DIRS = $(GSF_ROOT)/rtl/include $(GSF_ROOT)/rtl/common
export VERILOG_DEFINES      = -DGSF_SRAM_MACROS
export SDC_FILE             = $(GSF_ROOT)/syn/gsf.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# Yosys's abc hangs when TMPDIR is a long path
export TMPDIR = /tmp

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------
# Every macro the RAM wrappers can choose is listed, so one list serves both
# builds. A macro that a build does not use is only reported as unused.
GSF_SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
GSF_SRAM_MACROS = \
  RM_IHPSG13_1P_64x64_c2_bm_bist   \
  RM_IHPSG13_1P_256x8_c3_bm_bist   \
  RM_IHPSG13_1P_256x16_c2_bm_bist  \
  RM_IHPSG13_1P_256x32_c2_bm_bist  \
  RM_IHPSG13_1P_256x48_c2_bm_bist  \
  RM_IHPSG13_1P_256x64_c2_bm_bist  \
  RM_IHPSG13_1P_512x8_c3_bm_bist   \
  RM_IHPSG13_1P_512x16_c2_bm_bist  \
  RM_IHPSG13_1P_512x32_c2_bm_bist  \
  RM_IHPSG13_1P_512x64_c2_bm_bist  \
  RM_IHPSG13_1P_1024x8_c2_bm_bist  \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x8_c3_bm_bist  \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_2P_256x8_c2_bm_bist   \
  RM_IHPSG13_2P_256x16_c2_bm_bist  \
  RM_IHPSG13_2P_256x32_c2_bm_bist  \
  RM_IHPSG13_2P_512x8_c2_bm_bist   \
  RM_IHPSG13_2P_512x16_c2_bm_bist  \
  RM_IHPSG13_2P_512x32_c2_bm_bist  \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist

export CORNERS              = slow fast
export ADDITIONAL_LEFS      = $(foreach macro,$(GSF_SRAM_MACROS),$(GSF_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(GSF_SRAM_MACROS),$(GSF_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(GSF_SRAM_MACROS),$(GSF_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(GSF_SRAM_MACROS),$(GSF_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(GSF_SRAM_MACROS),$(GSF_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# ----------------------------------------------------------------------------
# Floorplan and power grid
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY     = 0.60

# A unit whose macros or ports set its size gets its own utilization
# (percent) and aspect ratio (height over width), so the widest macro fits
# in the core and the port pins fit on its edge
#                                   utilization  aspect
GSF_FLOORPLAN_small_spray         = 20           1
GSF_FLOORPLAN_small_replay_ram    = 25           0.5
GSF_FLOORPLAN_small_credit_tbl    = 35           1
GSF_FLOORPLAN_small_reseq         = 35           1
GSF_FLOORPLAN_small_ibuf_arb      = 35           1
GSF_FLOORPLAN_small_ebuf_arb      = 30           1

ifneq ($(GSF_FLOORPLAN_$(GSF_BUILD)_$(GSF_UNIT)),)
export CORE_UTILIZATION  = $(word 1,$(GSF_FLOORPLAN_$(GSF_BUILD)_$(GSF_UNIT)))
export CORE_ASPECT_RATIO = $(word 2,$(GSF_FLOORPLAN_$(GSF_BUILD)_$(GSF_UNIT)))
endif

# A 40 um halo keeps the channel between two macros placed pin edge to pin
# edge wide enough to route. With 20 um, reseq failed global routing there.
export MACRO_PLACE_HALO  = 40 40
export PDN_TCL           = $(GSF_ROOT)/syn/pdn.tcl

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN = 0.2

# The whole design is placed and timed but not routed. Global placement is
# timing-driven and the flow's post-placement timing repair runs after
# detailed placement, as a layout would. The floorplan's setup repair, the
# routability-driven pass and the per-step reports are left out to shorten
# the run, so synthesis buffers are removed before placement. sta.tcl
# writes the timing reports.
ifeq ($(GSF_UNIT),)
export REMOVE_ABC_BUFFERS     = 1
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_REPORT_METRICS    = 1
endif
