# OpenROAD flow configuration for ASAP7

BNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Top module, bnv_top or one unit for a unit-by-unit layout
BNV_TOP ?= bnv_top

# Units synthesized alone by make synth. The top is then synthesized with
# every unit as a black box and timed with the unit netlists linked in.
BNV_UNITS = bnv_cpl_engine bnv_cmd_table bnv_sq_arb bnv_data_buf bnv_exc \
  bnv_regs bnv_pi_rd bnv_pi_wr bnv_walker bnv_host_dma bnv_be_sched bnv_alloc_tracker
# Units laid out by make pnr, one after another. A unit of more than 40,000
# cells after synthesis at full size is laid out with the reduced sizes of
# syn/sizes.mk, which make pnr selects with BNV_LAYOUT_SIZE=1. The flow stops
# a unit that still has more than 40,000 cells. doc/synthesis.rst gives the
# figures of every unit at both sizes.
# The DMA engine and the tracker stay past the limit at the layout sizes, so
# their parts are laid out one by one. Only their few glue cells are in none
# of them. The tracker's level 3 half (bnv_trk_top) is laid out once for its
# two alike instances. The scheduler's read and write paths and look-ahead
# are laid out again with the protection engine, see syn/sizes.mk.
BNV_PNR_UNITS = bnv_exc bnv_pi_rd bnv_pi_wr bnv_regs bnv_cpl_engine bnv_cmd_table \
  bnv_data_buf bnv_sq_arb bnv_dma_rd bnv_dma_place bnv_dma_park bnv_dma_wr \
  bnv_be_sched bnv_be_rd_path bnv_be_wr_path bnv_sched_lookahead bnv_sched_ctl bnv_walker \
  bnv_trk_regs bnv_trk_dsm bnv_trk_fmt bnv_trk_pipe bnv_trk_breq bnv_trk_dram bnv_trk_out \
  bnv_trk_queue bnv_trk_decide bnv_trk_tags bnv_trk_top bnv_trk_park bnv_trk_miss \
  bnv_trk_fill bnv_trk_lines bnv_trk_flush
include $(BNV_ROOT)/syn/sizes.mk
BNV_LAYOUT_SIZE ?= 0
ifeq ($(BNV_LAYOUT_SIZE),1)
export VERILOG_TOP_PARAMS = $(BNV_LAYOUT_PARAMS_$(BNV_TOP))
endif
BNV_BLACKBOXES_bnv_top = bnv_regs bnv_sq_arb bnv_cmd_table bnv_walker bnv_host_dma \
  bnv_data_buf bnv_be_sched bnv_alloc_tracker bnv_cpl_engine bnv_exc
BNV_BLACKBOXES_bnv_be_sched = bnv_pi_rd bnv_pi_wr

# Submodules kept as their own modules, so that ABC maps each one alone.
# Only modules that belong to one unit are listed, because the unit
# netlists are read together for the top-level timing.
BNV_KEEP_bnv_cpl_engine = bnv_cq_state bnv_cqe_build bnv_coalesce bnv_msix_table
# The command table keeps only its namespace table and tag pool, because ABC
# buffers no net across a kept boundary and its stages share wide control nets.
BNV_KEEP_bnv_cmd_table = bnv_tag_pool bnv_ns_table
BNV_KEEP_bnv_sq_arb = bnv_sq_pick bnv_fetch_ctl bnv_fetch_ret
BNV_KEEP_bnv_walker = bnv_walk_lane bnv_walk_seg
BNV_KEEP_bnv_host_dma = bnv_dma_rd bnv_dma_place bnv_dma_merge bnv_dma_units bnv_dma_park bnv_dma_wr
BNV_KEEP_bnv_dma_place = bnv_dma_merge bnv_dma_units
BNV_KEEP_bnv_data_buf = bnv_buf_banks bnv_buf_alloc
BNV_KEEP_bnv_sched_ctl = bnv_sched_cam bnv_sched_count
BNV_KEEP_bnv_be_sched = bnv_sched_ctl bnv_sched_lookahead bnv_sched_trk bnv_sched_rsp \
  bnv_be_rd_path bnv_be_wr_path bnv_sched_cam bnv_sched_slot_status \
  bnv_sched_count
BNV_KEEP_bnv_alloc_tracker = bnv_trk_regs bnv_trk_dsm bnv_trk_pipe bnv_trk_breq bnv_trk_cache \
  bnv_trk_dram bnv_trk_group bnv_trk_table bnv_trk_lines bnv_trk_park bnv_trk_fmt \
  bnv_trk_decide bnv_trk_tags bnv_trk_fill bnv_trk_top bnv_trk_miss bnv_trk_flush \
  bnv_trk_queue bnv_trk_out
# The tracker's pipeline part keeps its table and entry group as the tracker does
BNV_KEEP_bnv_trk_pipe = bnv_trk_table bnv_trk_group
BNV_KEEP_bnv_regs = bnv_regs_bar0 bnv_ctrl_fsm bnv_regs_fw
BNV_KEEP_bnv_exc = bnv_exc_errlog bnv_exc_wdog

export PLATFORM = asap7
export DESIGN_NAME = $(BNV_TOP)
export DESIGN_NICKNAME = $(BNV_TOP)

# Expand the nested file lists, whose paths are relative to the repository
bnv_expand = $(if $(1),$(foreach word,$(shell cat $(BNV_ROOT)/$(1)),$(if $(filter -f,$(word)),,$(if $(filter %.f,$(word)),$(call bnv_expand,$(word)),$(BNV_ROOT)/$(word)))))

export VERILOG_FILES = $(call bnv_expand,syn/macros.f) $(call bnv_expand,rtl/bnv_top.f)
export VERILOG_DEFINES = -D BNV_ASAP7_MACROS
export SDC_FILE = $(BNV_ROOT)/syn/bnv_top.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
# Skip the SAT-based operator sharing because on the full design it ran for
# over 25 minutes without finishing. It only merges operators under exclusive
# conditions, so area comes out a little high and timing is not hurt.
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE :=
# Leave the units below a block as black boxes in the bottom-up runs only,
# so that a layout of one block still contains all of it
BNV_BOTTOM_UP ?= 0
ifeq ($(BNV_BOTTOM_UP),1)
export SYNTH_BLACKBOXES = $(BNV_BLACKBOXES_$(BNV_TOP))
endif
export BNV_KEEP = $(BNV_KEEP_$(BNV_TOP))
# Kept submodules whose instances are all alike share one module, mapped once
BNV_SHARE_bnv_alloc_tracker = bnv_trk_group bnv_trk_top
export BNV_SHARE = $(BNV_SHARE_$(BNV_TOP))
export SYNTH_CANONICALIZE_TCL = $(BNV_ROOT)/syn/keep.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
BNV_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(BNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The data buffer's global route ended with congestion at 40 % and at 25 %
# utilization, the second time with an overflow of 83 while 13 % of the
# routing resources were used, so its macros get a wider halo
BNV_MACRO_HALO_bnv_data_buf = 10 10
export MACRO_PLACE_HALO = $(or $(BNV_MACRO_HALO_$(BNV_TOP)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
# The data buffer's four 256-bit read ports and two write ports need more
# core edge and routing than 40 % utilization gives: at 40 % its global
# route ended with 63 congested regions along the port nets
BNV_CORE_UTILIZATION_bnv_data_buf = 25
# The command table's global route at 40 % ended with congestion (GRT-0116)
BNV_CORE_UTILIZATION_bnv_cmd_table = 30
export CORE_UTILIZATION ?= $(or $(BNV_CORE_UTILIZATION_$(BNV_TOP)),40)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# Hold repair
# The park's pointer flops drive the pins of its entry macro directly, and
# after the route their hold slack at BC came 3.1 ps short of what the
# repair after the clock tree had left, so that repair aims 20 ps higher
BNV_HOLD_MARGIN_bnv_dma_park = 20
# The scheduler splitter's context and pointer flops drive its RAM macros'
# address pins directly, and its first layout failed BC hold by 6.0 ps there
BNV_HOLD_MARGIN_bnv_sched_ctl = 20
export HOLD_SLACK_MARGIN = $(or $(BNV_HOLD_MARGIN_$(BNV_TOP)),0)
