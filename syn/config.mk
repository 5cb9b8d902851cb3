# ============================================================================
# config.mk
# OpenROAD flow settings for both builds
# ============================================================================

GSF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GSF_BUILD ?= small

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = gsf_top_$(GSF_BUILD)
export DESIGN_NICKNAME = gsf_$(GSF_BUILD)

# File lists are read recursively, dropping options and include folders
gsf_file_list = $(foreach item,$(filter-out -f +incdir+%,$(shell cat $(GSF_ROOT)/$(1))),$(if $(filter %.f,$(item)),$(call gsf_file_list,$(item)),$(GSF_ROOT)/$(item)))

export VERILOG_FILES        = $(call gsf_file_list,rtl/gsf_$(GSF_BUILD).f)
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
# Layout
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 0.2
