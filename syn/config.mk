HF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= hf_ifu

# sources
HF_RAM_MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x34 \
                fakeram7_256x32 fakeram7_2048x39 fakeram7_64x256 fakeram_512x8 \
                fakeregfile_64x64 fakeregfile_128x64

# build P unless the run names the file list of E
HF_FILE_LIST ?= rtl/hf_ifu_p.f
HF_LIST = $(shell cat $(HF_ROOT)/$(HF_FILE_LIST))
HF_RTL_FILES = $(addprefix $(HF_ROOT)/,$(filter-out +%,$(HF_LIST)))
export VERILOG_FILES ?= $(HF_RTL_FILES) \
                        $(HF_ROOT)/rtl/ram/hf_ram_sp_asap7.v \
                        $(HF_ROOT)/rtl/ram/hf_ram_1r1w_asap7.v
export VERILOG_INCLUDE_DIRS = $(HF_ROOT)/rtl/include
export VERILOG_DEFINES = -D HF_ASAP7_MACROS $(patsubst +define+%,-D %,$(filter +define+%,$(HF_LIST))) \
                         $(if $(HF_LAYOUT_REDUCED),-D HF_LAYOUT_REDUCED)
export SDC_FILE = $(HF_ROOT)/syn/constraints.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# the speed script took 11 minutes in ABC for hf_tage alone and did not finish
# hf_bpu in 15, so the single-pass mapping script is used
export ABC_AREA = 1
# ABC on the flattened hf_ifu (430,000 generic gates) ran for two hours without
# finishing, so modules above the platform's keep size are mapped one by one
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =
export TMPDIR = /tmp

# macros
export ADDITIONAL_LEFS = $(foreach macro,$(HF_RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HF_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
