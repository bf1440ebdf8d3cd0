export DESIGN_NAME = $(DOF_TOP)
export DESIGN_NICKNAME = dof
export PLATFORM = asap7

# the netlist comes from the project's own synthesis run
export SYNTH_NETLIST_FILES = $(DOF_NETLIST)
export SDC_FILE = $(DOF_SDC)

export ADDITIONAL_LEFS = $(foreach macro,$(DOF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DOF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners, the slow one for optimization
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# settings of one unit, where it has its own, ahead of the defaults below
-include $(DOF_PNR_DIR)/units/$(DESIGN_NAME).mk

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# repair every failing end point
export TNS_END_PERCENT = 100

# Routing takes up to 19 ps at BC from a few hold paths into the write data of
# the RAM banks of dof_band, dof_grad and dof_pyr, and the outputs of dof_csr
# missed hold at BC by 1 ps under the margin of 10 ps, so these units are
# repaired with a wider hold margin.
HOLD_WIDE_UNITS = dof_band dof_csr dof_grad dof_pyr
export HOLD_SLACK_MARGIN ?= $(if $(filter $(HOLD_WIDE_UNITS),$(DESIGN_NAME)),40,10)

# hooks
export PRE_FLOORPLAN_TCL = $(DOF_PNR_DIR)/floorplan_start.tcl
export POST_FLOORPLAN_TCL = $(DOF_PNR_DIR)/floorplan_end.tcl
export POST_CTS_TCL = $(DOF_PNR_DIR)/cts_end.tcl
# Detailed routing of dof_grad runs on one thread, which holds about 30 MB
# less than two, because its peak lies within 0.1 GB of the 4 GB allowed for
# a build.
SINGLE_THREAD_ROUTE_UNITS = dof_grad
export PRE_DETAIL_ROUTE_TCL = $(if $(filter $(SINGLE_THREAD_ROUTE_UNITS),$(DESIGN_NAME)),$(DOF_PNR_DIR)/route_start.tcl)
export POST_FINAL_REPORT_TCL = $(DOF_PNR_DIR)/signoff.tcl
