# OpenROAD flow setup for Bethel-RS on IHP SG13G2

# make pnr names the unit to lay out in DESIGN_NAME. The result folders carry the unit name,
# because make pnr-report, pnr-abstract and gl-layout look for them there.
export DESIGN_NAME ?= bth_top
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = ihp-sg13g2

BETHEL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SRAM_VIEWS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Expand the nested file lists into the source files. The flow expands every variable once
# without arguments, so an empty list name gives nothing.
expand_list = $(if $(1),$(foreach entry,$(shell sed 's/^-f //' $(BETHEL_ROOT)/$(1)),$(if $(filter %.f,$(entry)),$(call expand_list,$(entry)),$(BETHEL_ROOT)/$(entry))))

export VERILOG_FILES = $(call expand_list,rtl/bth.f)
# Take the size defines of the make call, for example BTH_REDUCED
BTH_DEFINES ?=
# Build the RAM wrappers on SRAM macros and the clock gates on the library cell, as make synth does
export VERILOG_DEFINES = -D BTH_SRAM_MACROS -D BTH_IHP_CELLS $(foreach define,$(BTH_DEFINES),-D $(define))
export SDC_FILE = $(BETHEL_ROOT)/syn/constraints.sdc
# The flow looks for the period in a clk_period variable or a number after -period, and
# constraints.sdc has neither, so the period is given here in ps
export ABC_CLOCK_PERIOD_IN_PS = 15625

export SYNTH_HDL_FRONTEND = slang

export SYNTH_ARGS = -noabc
# Time the slow and fast corners, because without CORNERS the flow reads the typical library only
export CORNERS = slow fast

# SRAM macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(wildcard $(SRAM_VIEWS)/lef/RM_IHPSG13_*.lef)
export ADDITIONAL_GDS = $(wildcard $(SRAM_VIEWS)/gds/RM_IHPSG13_*.gds)
export ADDITIONAL_SLOW_LIBS = $(wildcard $(SRAM_VIEWS)/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(wildcard $(SRAM_VIEWS)/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(wildcard $(SRAM_VIEWS)/lib/RM_IHPSG13_*_typ_1p20V_25C.lib)

# Floorplan and power grid, with Metal5 stripes over the macros
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 30 30
export PDN_TCL = $(BETHEL_ROOT)/syn/pdn.tcl
# The outer power ring ends 1 um inside the die edge with the platform margin of 17.5 um, and
# the Metal3 pads of its via stacks can then come within 0.395 um of a Metal3 pin on the right
# edge, depending on how the core width rounds to the site grid. A pin beside a VDD rail then
# has no legal via off its track, and detailed route of bth_dma_pack stalled at 36 to 39 Metal3
# spacing violations (0.18 um against the 0.21 um rule) at those pads. A margin of 18.5 um
# leaves at least 1.4 um between pins and pads on every edge. The first bth_cmdq run stalled
# the same way at 87 violations on its right edge.
export CORE_MARGIN = 18.5

export FASTROUTE_TCL = $(BETHEL_ROOT)/syn/fastroute.tcl

# The soft queue's payload RAM is 12 macros of 703 by 75 um, which with their halos need a
# taller core than 35% utilization gives its 5,000 cells.
#
# Global route blocks Metal2 to Metal4 over the whole area of each macro, so up to Metal5 no
# vertical wire can cross one. When repair_design buffered a net from a cell above a macro to
# a pin on its lower edge, the part left between driver and buffer had no path inside the
# search window of the 3D maze router, which stopped with GRT-0183. This happened with the
# reserved capacity and with the platform's 5% alike, so the unit keeps syn/fastroute.tcl and
# routes signals up to TopMetal1 instead, with TopMetal1 parasitics added for estimation.
# The routed run that followed left three Metal5 shorts and missed setup on its input paths.
ifeq ($(DESIGN_NAME),bth_sort_queue)
export CORE_UTILIZATION = 20
export MAX_ROUTING_LAYER = TopMetal1
export LAYER_PARASITICS_FILE = $(BETHEL_ROOT)/syn/layer_rc.tcl
endif

# In that run the read enable of all twelve macros, which i_sort_ready reaches through about
# 7 ns of logic after its 4 ns input budget, was repaired at global route from -0.638 ns to
# +0.008 ns, and hold repair had put 4.8 ns of delay cells for the macro inputs' hold on the
# shared part of that cone. The extracted parasitics after detailed route took the path to
# -0.367 ns at the slow corner. Its repairs, and the hold repair's limit on setup, aimed 0.5 ns
# above zero, and the second run passed. The run on commit 3e97e74 ended at -0.001 ns on the
# same path, through five hold delay cells, so the margin is now 1.0 ns.
ifeq ($(DESIGN_NAME),bth_sort_queue)
export SETUP_SLACK_MARGIN = 1.0
endif

# bth_gmd_bank holds its body sets in twelve macros of 784 by 119 um beside 9,125 cells and
# 3,092 ports. Metal2 to Metal4 are blocked over each macro as in bth_sort_queue and
# bth_sel_summary, whose global routes stopped or overflowed over their macros until they
# routed up to TopMetal1, so this unit routes up to TopMetal1 from its first run.
ifeq ($(DESIGN_NAME),bth_gmd_bank)
export MAX_ROUTING_LAYER = TopMetal1
export LAYER_PARASITICS_FILE = $(BETHEL_ROOT)/syn/layer_rc.tcl
endif

# Six bank RAMs of the reduced size in two columns of three at x = 151.2 and 1,134 um, with
# their pins facing down, for an instance prefix and the y of the three rows
bank_ram = $(1)u_ram.g_macro.u_macro.g_bank[0].g_column[$(2)].g_512x64.u_macro $(3) $(4) R0
bank_rams = $(call bank_ram,$(1),0,151.2,$(word 1,$(2))) $(call bank_ram,$(1),1,151.2,$(word 2,$(2))) \
  $(call bank_ram,$(1),2,151.2,$(word 3,$(2))) $(call bank_ram,$(1),3,1134,$(word 1,$(2))) \
  $(call bank_ram,$(1),4,1134,$(word 2,$(2))) $(call bank_ram,$(1),5,1134,$(word 3,$(2)))

# At the reduced size the bank has six macros of 784 by 191 um, 4,302 cells and 1,558 ports.
# The macro placer stacked five of them 60 um apart with their pins at mixed ends, and global
# route overflowed in 179 places in the channels at the pin ends. syn/sram_place.tcl fixes
# them as in bth_gmd_body, in two columns of three with their pins facing down and the rows
# 119 um apart, and the cells get the bands above and below and the channel between columns.
ifeq ($(DESIGN_NAME)$(filter BTH_REDUCED,$(BTH_DEFINES)),bth_gmd_bankBTH_REDUCED)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2070.5 1380.5
export CORE_AREA = 18.5 18.5 2052 1362
export MACRO_PLACE_HALO = 60 60
export MACRO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/sram_place.tcl
export BTH_SRAM_PLACEMENT = $(call bank_rams,,302.4 612.36 922.32)
endif

# bth_ctx_resume has 3,043 ports and a record RAM of 596 by 119 um, which the macro placer
# puts in the lower left corner. Placed by connectivity, 711 pins sat on the bottom edge below
# the RAM, whose nets had only the 49 um channel under it, and global route overflowed over the
# RAM. The RAM is fixed in that corner and the pins are kept off the edges beside it and its
# halo. The larger core and the pins two tracks apart give the pins room on the other edges.
# The layout on commit 0781ce8 passes with the fixed RAM and the pin exclusions.
ifeq ($(DESIGN_NAME),bth_ctx_resume)
export CORE_UTILIZATION = 20
export MACRO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/ctx_resume_macro.tcl
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks -exclude bottom:0-700 \
  -exclude left:0-220
endif

# bth_clock_gate is one clock-gating cell, and bth_soft_pass and bth_soft_out have under 100
# cells each. A core sized by utilization would be narrower than the power ring and the first
# TopMetal1 stripe, where the power grid of both small units stopped (PDN-0185), so each gets
# a fixed 100 um core.
ifneq ($(filter $(DESIGN_NAME),bth_clock_gate bth_soft_pass bth_soft_out),)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 137 137
export CORE_AREA = 18.5 18.5 118.5 118.5
endif

# bth_sel_summary is 421 cells beside two summary macros of 784 by 64 um, which at 35%
# utilization are wider than its core, and floorplanning stopped. At 12% the core is 940 um
# wide, room for a macro and its halos. Global route then overflowed in 80 places over the
# macros, where Metal2 to Metal4 are blocked, so the unit routes up to TopMetal1 as
# bth_sort_queue does.
ifeq ($(DESIGN_NAME),bth_sel_summary)
export CORE_UTILIZATION = 12
export MAX_ROUTING_LAYER = TopMetal1
export LAYER_PARASITICS_FILE = $(BETHEL_ROOT)/syn/layer_rc.tcl
endif

# bth_sel_fix has the most cell pins of the units laid out (109,886), and about half of its
# cells abutted a neighbour, so its first detailed-route iteration left 21,875 violations, 80%
# of them Metal2 spacing and shorts. One site of padding on each side keeps neighbouring cells
# two sites apart for the pin vias, for 6% more global-route wire. The reduced layout with the
# padding routed with no violation.
ifeq ($(DESIGN_NAME),bth_sel_fix)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif

# The record payload of bth_hdd passes from its input ports to its output ports within one
# cycle, through the reset gating of the record select. Repair at global route left those
# paths at +0.005 ns, and the extracted parasitics after detailed route took them to -0.073 ns
# at the slow corner, so its repairs aim 0.3 ns above zero.
ifeq ($(DESIGN_NAME),bth_hdd)
export SETUP_SLACK_MARGIN = 0.3
endif

export HOLD_SLACK_MARGIN = 0.2
export PRE_CTS_TCL = $(BETHEL_ROOT)/syn/cts_setup.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BETHEL_ROOT)/syn/buffer_limit.tcl
export PRE_FINAL_REPORT_TCL = $(BETHEL_ROOT)/syn/hold_guard_clear.tcl
export TNS_END_PERCENT = 100

# Decap cells break rule M1.b, so the rows are filled with fill cells only
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Write the worst slack of each corner and the unrouted net count after the final report
export POST_FINAL_REPORT_TCL = $(BETHEL_ROOT)/syn/final_checks.tcl

# Hard blocks of a hierarchical layout. The Makefile gives each block as the results folder of
# the child's own layout followed by the child's name, and a Yosys script that gives the
# matching instances the child's cell.
#
# The blocks are not in ADDITIONAL_LIBS, because the flow then blackboxes every instance of a
# module by name, and an instance with other parameter values must stay flat. Synthesis reads
# the typical corner, which the abstracts do not have. It needs only the ports and area of a
# block, so it takes the slow model.
#
# A block's supply pins are its own ring and stripes on TopMetal1 and TopMetal2, the layers of
# the parent's stripes, which pdngen stops short of every block. Each block is therefore placed
# with its corner on multiples of the stripe pitch of 75.6 um, where its stripes continue the
# parent's, and syn/block_pdn.tcl extends the parent's stripes onto them. The vertical pitch is
# doubled to 151.2 um, so that the pins on the side edges also sit on the Metal3 tracks.
BTH_BLOCKS ?=
ifneq ($(strip $(BTH_BLOCKS)),)
export BTH_BLOCK_CELLS = $(sort $(notdir $(BTH_BLOCKS)))
export BTH_BLOCK_PITCH = 75.6 151.2
export ADDITIONAL_LEFS += $(addsuffix .lef,$(BTH_BLOCKS))
export ADDITIONAL_GDS += $(foreach block,$(BTH_BLOCKS),$(dir $(block))6_final.gds)
export ADDITIONAL_SLOW_LIBS += $(addsuffix _slow.lib,$(BTH_BLOCKS))
export ADDITIONAL_FAST_LIBS += $(addsuffix _fast.lib,$(BTH_BLOCKS))
export ADDITIONAL_TYP_LIBS += $(addsuffix _slow.lib,$(BTH_BLOCKS))
export SYNTH_CANONICALIZE_TCL = $(BTH_BLOCK_SCRIPT)
export MACRO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/block_place.tcl
export POST_PDN_TCL = $(BETHEL_ROOT)/syn/block_pdn.tcl
export BTH_NESTED_BLOCKS
endif

# bth_dma takes its reader, source buffer and three data packers as blocks of 686, 599 and
# 760 um square. The packers sit in a row along the bottom edge, and the reader and buffer
# above the first two, so the glue (the writer, the outcome packer and the reliability
# buffer) gets the upper right corner and the channels. The halo of 60 um keeps cells at
# least 60 um from a block, and the block pitch leaves channels of 147 um between blocks for
# the pins on their facing edges. The core is fixed because a size from utilization would not
# follow the block rows.
#
# A packer has 473 of its pins on its right edge. With the core 65 um right of the third
# packer, global route of the first run overflowed in 294 places in that channel, so the core
# is 150 um wider and that channel is wider than the others.
ifeq ($(DESIGN_NAME),bth_dma)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2958.5 1828.5
export CORE_AREA = 18.5 18.5 2940 1810
export MACRO_PLACE_HALO = 60 60
export BTH_BLOCK_PLACEMENT = g_pack[0].u_pack 151.2 151.2 g_pack[1].u_pack 1058.4 151.2 \
  g_pack[2].u_pack 1965.6 151.2 u_rd 151.2 1058.4 u_src_buf 982.8 1058.4
endif

# bth_gmd_body_step has 926 inputs and 768 outputs and no flop. Placed by connectivity alone,
# its pins came out spread over all four edges, and in bth_gmd_body the nets from one step to
# the other and back to the row registers had to go round both blocks. Global route of that
# body overflowed over the blocks and RAMs and did not converge. The step keeps its inputs on
# the left edge and its outputs on the right edge, one Metal3 track apart at the least, because
# the default spacing of two tracks leaves only about 800 places on an edge of 766 um. The body
# is now laid out flat, and the step's passing layout keeps these pins.
ifeq ($(DESIGN_NAME),bth_gmd_body_step)
export PRE_IO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/step_pins.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# bth_gmd_body at the reduced size is laid out flat, 49,661 cells in synthesis. With its two
# steps as blocks, global route overflowed over the blocks in three runs, because the nets
# between the steps and the row registers had only the channels beside the blocks.
# syn/sram_place.tcl fixes the six bank RAMs of 784 by 191 um in the upper half, as in the
# reduced bth_gmd_bank, in two columns of three with their pins facing down and the rows 119 um
# apart. The steps, the row registers and the bank's cells get the lower half, about 2.2 mm^2.
# Signals stop at Metal5, because the body is a block of bth_gmd and its abstract keeps
# TopMetal1 and TopMetal2 for its supply pins.
ifeq ($(DESIGN_NAME),bth_gmd_body)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2070.5 2080.5
export CORE_AREA = 18.5 18.5 2052 2062
export MACRO_PLACE_HALO = 60 60
export MACRO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/sram_place.tcl
export BTH_SRAM_PLACEMENT = $(call bank_rams,u_bank.,1171.8 1481.76 1791.72)
endif

# bth_gmd at the reduced size takes its body, of 2,070.5 by 2,080.5 um, and its tail, whose
# floorplan at 35% utilization is about 1,214 um square, as blocks side by side along the
# bottom edge. The glue (the pass control and the script) gets the area above the tail and the
# channel between the blocks. The core was sized for an earlier body of 2,353.5 by 2,183.5 um
# and still holds a tail layout up to 1,300 um square. No run of bth_gmd has been made.
ifeq ($(DESIGN_NAME),bth_gmd)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 4100.5 2450.5
export CORE_AREA = 18.5 18.5 4082 2432
export MACRO_PLACE_HALO = 60 60
export BTH_BLOCK_PLACEMENT = u_body 151.2 151.2 u_tail 2721.6 151.2
endif

# bth_sel at the reduced size takes its correction, scoring and choice units as blocks, which
# their own floorplans make 912.9, 633.5 and 431.3 um square. The correction and scoring units
# sit side by side above a band of 375 um along the bottom edge, and the choice unit above the
# scoring unit, so the glue (the row reader, the write-out, and the summary and candidate
# table, which are flops at this size) gets that band and the channels between the blocks.
# The band is there because the two lower blocks have most of their pins on their bottom
# edges (845 of 1,243 and 750 of 1,873), and with the blocks 133 um above the core edge global
# route overflowed in that channel. The core is fixed because a size from utilization would
# not follow the blocks. A halo of 60 um keeps cells off the block edges, as in bth_dma.
ifeq ($(DESIGN_NAME),bth_sel)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 2198.5 2100.5
export CORE_AREA = 18.5 18.5 2180 2082
export MACRO_PLACE_HALO = 60 60
export BTH_BLOCK_PLACEMENT = u_fix 151.2 453.6 u_score 1360.8 453.6 u_choose 1360.8 1360.8
endif

# syn/sram_place.tcl fixes the two root queue RAMs of 417 by 336 um side by side above the
# correction unit, which reads them, with their pins facing down towards it. They stand 188 um
# apart. Keep at least 82 um between RAMs, because in the full-size floorplan the cell rails
# between two RAM columns 63 um apart met no VDD stripe on TopMetal1, and the supply check of
# the floorplan failed.
ifeq ($(DESIGN_NAME),bth_sel)
export MACRO_PLACEMENT_TCL = $(BETHEL_ROOT)/syn/sram_place.tcl
export BTH_SRAM_PLACEMENT = \
  g_queue[0].u_queue.g_macro.u_macro.g_bank[0].g_column[0].g_1024x32.u_macro 151.2 1512 R0 \
  g_queue[1].u_queue.g_macro.u_macro.g_bank[0].g_column[0].g_1024x32.u_macro 756 1512 R0
endif

# Blocks and RAMs cover the lower metals over about half the core, and the global routes of
# bth_sort_queue and bth_sel_summary finished only once they could use TopMetal1 over their
# RAMs. bth_sel therefore routes up to TopMetal1 from its first run, over the blocks between
# their supply pins as well.
ifeq ($(DESIGN_NAME),bth_sel)
export MAX_ROUTING_LAYER = TopMetal1
export LAYER_PARASITICS_FILE = $(BETHEL_ROOT)/syn/layer_rc.tcl
endif
