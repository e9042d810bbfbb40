# CRO_UNIT lays out one unit instance (CRO_UNIT_INDEX picks the instance of a
# unit placed twice) under the layout name CRO_LAYOUT. units have interface
# ports, which the slang front end refuses on a top, so the read step
# elaborates cro_tre (CRO_READ=1) and keeps the one instance as the top
CRO_LAYOUT ?= $(CRO_UNIT)
ifeq ($(strip $(CRO_UNIT)),)
export DESIGN_NAME     = cro_tre
export DESIGN_NICKNAME = cro_tre
else ifeq ($(CRO_READ),1)
export DESIGN_NAME     = cro_tre
export DESIGN_NICKNAME = $(CRO_LAYOUT)
else
export DESIGN_NAME     = $(CRO_UNIT)
export DESIGN_NICKNAME = $(CRO_LAYOUT)
endif
export PLATFORM        = asap7

CRO_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# sources
export VERILOG_FILES := $(addprefix $(CRO_ROOT)/,$(shell cd $(CRO_ROOT) && \
	bash -c 'source dv/scripts/builds.sh && build_sources rtl/cro_tre.f rtl/common/macros.f'))
export VERILOG_INCLUDE_DIRS = $(CRO_ROOT)/rtl/pkg
export VERILOG_DEFINES      = -D CRO_RAM_MACROS
export SDC_FILE             = $(CRO_ROOT)/syn/constraints.sdc

# synthesis
# arrays outside the RAM wrappers are register files read in parallel, so
# they are built from flops and never inferred as memories
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --no-implicit-memories
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# the speed script of abc takes hours on units of 250,000 gates
export ABC_AREA = 1

# keep every unit as its own module so cells and paths can be assigned to it,
# except the units that CRO_BLACKBOX leaves out of the run
UNIT_INSTANCES = \
	cro_parse$$cro_tre.g_port[0].u_parse \
	cro_parse$$cro_tre.g_port[1].u_parse \
	cro_flow$$cro_tre.u_flow \
	cro_fcache$$cro_tre.u_fcache \
	cro_tcpst$$cro_tre.u_tcpst \
	cro_emit$$cro_tre.u_emit \
	cro_mem$$cro_tre.u_mem \
	cro_csr$$cro_tre.u_csr \
	cro_age$$cro_tre.u_age \
	cro_age_sweep$$cro_tre.u_sweep \
	cro_age_track$$cro_tre.u_track \
	cro_seg$$cro_tre.u_seg \
	cro_buf$$cro_tre.u_buf \
	cro_frag$$cro_tre.u_frag
# cro_seg is mapped in parts, because abc on the whole unit exceeds the memory of the machine
SEG_PARTS = \
	cro_seg_ctrl$$cro_tre.u_seg.u_ctrl \
	cro_seg_front$$cro_tre.u_seg.u_ctrl.u_front \
	cro_seg_decide$$cro_tre.u_seg.u_ctrl.u_front.u_decide \
	cro_seg_apply$$cro_tre.u_seg.u_ctrl.u_front.u_apply \
	cro_seg_miss$$cro_tre.u_seg.u_ctrl.u_miss \
	cro_seg_back$$cro_tre.u_seg.u_ctrl.u_back \
	cro_seg_plan$$cro_tre.u_seg.u_ctrl.u_plan \
	cro_seg_ready$$cro_tre.u_seg.u_ctrl.u_ready \
	cro_seg_store$$cro_tre.u_seg.u_store \
	cro_seg_store_port$$cro_tre.u_seg.u_store.g_port[0].u_port \
	cro_seg_store_port$$cro_tre.u_seg.u_store.g_port[1].u_port
ifeq ($(strip $(CRO_UNIT)),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = $(foreach unit,$(UNIT_INSTANCES),\
	$(if $(filter $(word 1,$(subst $$, ,$(unit))),$(CRO_BLACKBOX)),,$(unit))) \
	$(if $(filter cro_seg,$(CRO_BLACKBOX)),,$(SEG_PARTS))
else
export CRO_UNIT_INSTANCE = $(word $(or $(CRO_UNIT_INDEX),1),$(filter $(CRO_UNIT)$$%,$(UNIT_INSTANCES)))
ifeq ($(CRO_UNIT),cro_seg)
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = $(SEG_PARTS)
endif
endif
ifneq ($(strip $(CRO_BLACKBOX) $(CRO_UNIT)),)
export SYNTH_CANONICALIZE_TCL = $(CRO_ROOT)/syn/blackbox.tcl
endif

# macros
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
# a halo of 2 um left channels of 4.5 um between the RAM macros of cro_buf,
# which the power grid could not fill
export MACRO_PLACE_HALO = 5 5
export TNS_END_PERCENT  = 100

# clock tree. hold is repaired to 20 ps above zero, because the routed wires
# change the fast-corner delays after the repair
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN      = 20
export POST_CTS_TCL           = $(CRO_ROOT)/syn/cts_repair.tcl

# a unit alone has thousands of ports, mostly the configuration bus, so its
# pins take two layers on each side
ifneq ($(strip $(CRO_UNIT)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
