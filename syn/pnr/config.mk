# DESIGN

# The caller names the unit (DESIGN_NAME) and its netlist from synthesis (SYNTH_NETLIST_FILES).
export PLATFORM = ihp-sg13g2
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))layout.sdc
export CORNERS = slow fast

# SRAM MACROS

SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(shell grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYNTH_NETLIST_FILES) | sort -u)
export ADDITIONAL_LEFS := $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS := $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS := $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS := $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS := $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

export PDN_TCL = $(dir $(DESIGN_CONFIG))pdn.tcl
export MACRO_PLACE_HALO = 40 40

# FLOORPLAN

# Units with macros get a core that holds each macro with its halo and leaves the cells about
# half of the rest. The others are sized by utilization.
ifeq ($(DESIGN_NAME),cbd_sample_ring)
  export DIE_AREA = 0 0 1680 840
  export CORE_AREA = 20 20 1660 820
endif
ifeq ($(DESIGN_NAME),cbd_record_out)
  export DIE_AREA = 0 0 1900 1900
  export CORE_AREA = 20 20 1880 1880
endif
ifeq ($(DESIGN_NAME),cbd_back)
  export DIE_AREA = 0 0 1500 1500
  export CORE_AREA = 20 20 1480 1480
endif
ifeq ($(DESIGN_NAME),cbd_front)
  export DIE_AREA = 0 0 1400 1400
  export CORE_AREA = 20 20 1380 1380
endif
ifeq ($(DESIGN_NAME),cbd_scanner)
  export DIE_AREA = 0 0 1100 1100
  export CORE_AREA = 20 20 1080 1080
endif
ifeq ($(DESIGN_NAME),cbd_frame_sync)
  export DIE_AREA = 0 0 1000 1000
  export CORE_AREA = 20 20 980 980
endif
ifeq ($(DIE_AREA),)
  export CORE_UTILIZATION = 50
endif

# TIMING REPAIR

export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 0.05

# REPORTS

# IR drop is not part of this check.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_report.tcl
