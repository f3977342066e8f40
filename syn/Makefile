CJ_ROOT ?= $(abspath ..)
NUM_CORES ?= 4
SYN_BUILD ?= $(CJ_ROOT)/build/syn

# The whole top level needs more than 20 GB in yosys, so synthesis is run
# unit by unit by default. SYNTH_UNITS=cj_roe_top runs it whole.
SYNTH_UNITS ?= cj_link cj_sch cj_prs cj_reg
TIMING_UNITS ?= cj_prs cj_sch cj_reg cj_link

# LAYOUTS
# A layout is meant to stay under about 40,000 cells, so the block is laid
# out in pieces that fit at full size. A layout at reduced size gets its own
# name, with the unit in <name>_TOP and its parameter overrides in
# <name>_PARAMS (name and value pairs, passed to yosys), for example
#   PNR_UNITS += cj_axc_gather_8
#   cj_axc_gather_8_TOP = cj_axc_gather
#   cj_axc_gather_8_PARAMS = AXC_N 8
# A reduced size counts only after the unit's own tests pass at that size.
# A unit whose ports do not fit around its die at the utilization of
# config.mk gets a lower one in <name>_UTILIZATION.
PNR_UNITS ?= cj_hdlc_egr cj_prs_rxq cj_hdlc_ing cj_fcm_ing cj_fcm_egr cj_trk cj_cwd

cj_trk_UTILIZATION = 12

# Buffered timing settings. repair_timing is off by default because it had
# not finished its first pass on cj_sch after ten minutes.
TIMING_MAX_FANOUT ?= 16
TIMING_UTILIZATION ?= 40
TIMING_REPAIR ?= 0
TIMING_TNS_PERCENT ?= 100

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must point at the OpenROAD-flow-scripts flow folder)
endif

# Yosys's abc can hang on a long TMPDIR, so a short one is forced. The flow
# runs its yosys recipe twice under a parallel make, so it gets -j1.
orfs = env TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(SYN_BUILD)/$(1) \
	CJ_ROOT=$(CJ_ROOT) CJ_TOP=$(or $($(1)_TOP),$(1)) CJ_NICKNAME=$(1) \
	CJ_PARAMS="$($(1)_PARAMS)" CJ_BLACKBOXES="$($(1)_BLACKBOXES)" NUM_CORES=$(NUM_CORES) \
	$(if $($(1)_UTILIZATION),CORE_UTILIZATION=$($(1)_UTILIZATION))

result_dir = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base

.PHONY: synth pnr timing clean
.PHONY: $(addprefix synth-,$(SYNTH_UNITS)) $(addprefix pnr-,$(PNR_UNITS))
.PHONY: $(addprefix timing-,$(TIMING_UNITS))
.PHONY: layout-summary $(addprefix layout-summary-,$(PNR_UNITS))
.PHONY: netlist-sim synth-top-hier timing-top-hier

# SYNTHESIS AND WC TIMING
synth: $(addprefix synth-,$(SYNTH_UNITS))
	cat $(foreach unit,$(SYNTH_UNITS),$(SYN_BUILD)/$(unit)/wc_summary.rpt)

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	mkdir -p $(SYN_BUILD)/$*
	( git -C $(CJ_ROOT) log -1 --format=%h -- rtl 2>/dev/null || echo unknown ) > $(SYN_BUILD)/$*/rtl_rev.txt
	if [ -n "$$(git -C $(CJ_ROOT) status --porcelain -- rtl 2>/dev/null)" ]; then \
	  sed -i 's/$$/ with local RTL changes/' $(SYN_BUILD)/$*/rtl_rev.txt; \
	fi
	$(call orfs,$*) synth
	$(call orfs,$*) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_BUILD)/$*/wc_libs.txt
	CJ_WC_LIBS="$$(cat $(SYN_BUILD)/$*/wc_libs.txt)" \
	CJ_NETLIST=$(call result_dir,$*)/1_2_yosys.v \
	CJ_SDC=$(CURDIR)/constraint.sdc \
	CJ_REPORT_DIR=$(SYN_BUILD)/$* \
	DESIGN_NAME=$(or $($*_TOP),$*) \
	sta -no_splash -exit sta_wc.tcl > $(SYN_BUILD)/$*/sta_wc.log 2>&1

# HIERARCHICAL BLOCK NETLIST
# The top level is synthesized with the units as black boxes, only up to
# the yosys netlist, because the flow's database cannot hold a black box.
# The last netlist of each unit in HIER_UNITS is put under it. cj_link is
# built once, with LINK 0, and stands for all four links. The four differ
# only in the link number that their table inputs compare, so the assembled
# netlist is right for area and timing but not for simulation. A unit
# without a netlist stays a black box, and then the target prints the
# summary and fails.
HIER_UNITS ?= cj_link cj_sch cj_prs cj_reg
HIER_DIR = $(SYN_BUILD)/top_hier
cj_roe_top_shell_TOP = cj_roe_top
cj_roe_top_shell_BLACKBOXES = $(HIER_UNITS)

synth-top-hier:
	mkdir -p $(HIER_DIR) $(SYN_BUILD)/cj_roe_top_shell
	rm -f $(HIER_DIR)/*.rpt $(HIER_DIR)/*.v
	$(call orfs,cj_roe_top_shell) $(call result_dir,cj_roe_top_shell)/1_2_yosys.v
	$(call orfs,cj_roe_top_shell) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(HIER_DIR)/wc_libs.txt
	python3 assemble_hier.py --shell $(call result_dir,cj_roe_top_shell)/1_2_yosys.v \
	  $(foreach unit,$(HIER_UNITS),--unit $(unit)=$(call result_dir,$(unit))/1_2_yosys.v) \
	  --out $(HIER_DIR)/cj_roe_top_hier.v --status $(HIER_DIR)/units.txt
	$(foreach unit,$(HIER_UNITS),test ! -f $(call result_dir,$(unit))/1_2_yosys.v || \
	  echo "$(unit) rtl $$(cat $(SYN_BUILD)/$(unit)/rtl_rev.txt 2>/dev/null || echo unknown)" >> $(HIER_DIR)/units.txt;)
	CJ_WC_LIBS="$$(cat $(HIER_DIR)/wc_libs.txt)" \
	CJ_NETLIST=$(HIER_DIR)/cj_roe_top_hier.v \
	CJ_SDC=$(CURDIR)/constraint.sdc \
	CJ_REPORT_DIR=$(HIER_DIR) \
	DESIGN_NAME=cj_roe_top \
	sta -no_splash -exit sta_hier.tcl > $(HIER_DIR)/sta_hier.log 2>&1
	cat $(HIER_DIR)/units.txt $(HIER_DIR)/hier_summary.rpt
	! grep -q ' missing ' $(HIER_DIR)/units.txt

# WC TIMING AFTER BUFFERING
# The netlist from the last synth-<unit> is used as it stands. The last
# commit that changed rtl/ when that synthesis started is copied into the
# summary, because the flow reads the RTL only at its start.
# OpenSTA reads a script line by line as it runs, so a copy is run to keep an
# edit made during a long run from breaking it.
timing: $(addprefix timing-,$(TIMING_UNITS))
	cat $(foreach unit,$(TIMING_UNITS),$(SYN_BUILD)/$(unit)/timing_summary.rpt)

$(addprefix timing-,$(TIMING_UNITS)): timing-%:
	test -f $(call result_dir,$*)/1_2_yosys.v || $(MAKE) synth-$*
	$(call timing_run,$*,$(SYN_BUILD)/$*,$(call result_dir,$*)/1_2_yosys.v,$(or $($*_TOP),$*),\
	  $$(cat $(SYN_BUILD)/$*/rtl_rev.txt 2>/dev/null || echo unknown))

# The assembled block netlist of synth-top-hier, with the top level's ports
timing-top-hier:
	test -f $(HIER_DIR)/cj_roe_top_hier.v
	$(call timing_run,cj_roe_top_shell,$(HIER_DIR),$(HIER_DIR)/cj_roe_top_hier.v,cj_roe_top,\
	  $$(sed -n 's/^[a-z_]* rtl //p' $(HIER_DIR)/units.txt | sort -u | tr '\n' ' '))

# Buffering and WC timing of netlist $(3) with top $(4), flow settings of
# layout name $(1), reports in $(2) and RTL revision $(5)
define timing_run
	cp timing_wc.tcl $(2)/timing_wc.tcl
	$(call orfs,$(1)) print-WC_LIB_FILES print-BC_LIB_FILES print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS \
	  print-SET_RC_TCL print-PLACE_SITE print-DONT_USE_CELLS > $(2)/flow_vars.txt
	CJ_WC_LIBS="$$(sed -n 's/^WC_LIB_FILES: //p' $(2)/flow_vars.txt)" \
	CJ_BC_LIBS="$$(sed -n 's/^BC_LIB_FILES: //p' $(2)/flow_vars.txt)" \
	CJ_LEFS="$$(sed -n 's/^\(TECH_LEF\|SC_LEF\|ADDITIONAL_LEFS\): //p' $(2)/flow_vars.txt)" \
	CJ_RC_TCL="$$(sed -n 's/^SET_RC_TCL: //p' $(2)/flow_vars.txt)" \
	CJ_SITE="$$(sed -n 's/^PLACE_SITE: //p' $(2)/flow_vars.txt)" \
	CJ_DONT_USE="$$(sed -n 's/^DONT_USE_CELLS: //p' $(2)/flow_vars.txt)" \
	CJ_RTL_REV="$(strip $(5))" \
	CJ_NETLIST=$(3) \
	CJ_SDC=$(CURDIR)/constraint.sdc \
	CJ_REPORT_DIR=$(2) \
	CJ_MAX_FANOUT=$(TIMING_MAX_FANOUT) \
	CJ_UTILIZATION=$(TIMING_UTILIZATION) \
	CJ_REPAIR_TIMING=$(TIMING_REPAIR) \
	CJ_TNS_PERCENT=$(TIMING_TNS_PERCENT) \
	DESIGN_NAME=$(4) \
	openroad -no_splash -exit $(2)/timing_wc.tcl > $(2)/timing_wc.log 2>&1
	cat $(2)/timing_summary.rpt
endef

# PLACE AND ROUTE, UNIT BY UNIT
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	mkdir -p $(SYN_BUILD)/$*
	$(call orfs,$*) finish

# LAYOUT SUMMARY
# Reads a finished layout in SYN_BUILD and writes the summary to
# SUMMARY_DIR, so that a layout run elsewhere can be read without writing
# into its results.
SUMMARY_DIR ?= $(SYN_BUILD)

layout-summary: $(addprefix layout-summary-,$(PNR_UNITS))

# The summary's own log goes to SUMMARY_DIR, not to the layout's logs. A
# layout that misses a requirement still prints its summary and then fails.
$(addprefix layout-summary-,$(PNR_UNITS)): layout-summary-%:
	mkdir -p $(SUMMARY_DIR)/$*_summary_logs
	rm -f $(SUMMARY_DIR)/$*_layout_summary.rpt
	status=0; \
	CJ_SUMMARY=$(SUMMARY_DIR)/$*_layout_summary.rpt \
	CJ_FLOW_LOGS=$(SYN_BUILD)/$*/logs/asap7/$*/base \
	  $(call orfs,$*) run RUN_SCRIPT=$(CURDIR)/layout_summary.tcl \
	  LOG_DIR=$(SUMMARY_DIR)/$*_summary_logs RUN_LOG_NAME_STEM=layout_summary || status=$$?; \
	cat $(SUMMARY_DIR)/$*_layout_summary.rpt && exit $$status

# NETLIST SIMULATION
# make netlist-sim runs every check below, prints PASS or FAIL for each and
# fails if one fails. Every flop starts unknown, and the macros start with
# random words (+cj_ram_random) as a RAM does at power-up.
NETLIST_SIM_DIR ?= $(SYN_BUILD)/netlist_sim
NETLIST_SIM_CHECKS ?= hdlc-egr reset-cj_link reset-cj_sch reset-cj_prs reset-cj_reg loopback
cell_models = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
macro_models = $(sort $(wildcard $(CURDIR)/models/*.v))

netlist-sim:
	status=0; for check in $(NETLIST_SIM_CHECKS); do \
	  if $(MAKE) --no-print-directory netlist-sim-$$check; then echo "netlist-sim-$$check: PASS"; \
	  else echo "netlist-sim-$$check: FAIL"; status=1; fi; \
	done; exit $$status

# SLOW C&M TRANSMITTER
# The transmitter bench runs in Icarus twice: on the RTL with the macro
# models, and on a synthesized netlist of cj_hdlc_egr with the ASAP7 cell
# models. Each run must print PASS. A floating input fails the build step.
# The RTL can hide one, because an unknown if condition takes the else
# branch, while the gates pass it on.
NETLIST_SIM_NETLIST ?= $(call result_dir,cj_hdlc_egr)/1_2_yosys.v
hdlc_egr_rtl = $(addprefix $(CJ_ROOT)/rtl/,cj_hdlc_egr.v cj_hdlc_tx_head.v cj_hdlc_tx_ring.v \
	cj_hdlc_tx_line.v cj_ram_dp.v \
	cj_ram_dpm.v cj_ram_tile.v cj_crc16_d8.v)
netlist_bench = $(CJ_ROOT)/dv/unit/hdlc/tb_hdlc_egr_gl.sv

netlist-sim-hdlc-egr:
	test $(words $(cell_models)) -eq 5 && test $(words $(macro_models)) -eq 4
	test -f $(NETLIST_SIM_NETLIST)
	mkdir -p $(NETLIST_SIM_DIR)
	rm -f $(NETLIST_SIM_DIR)/*.vvp $(NETLIST_SIM_DIR)/*.log
	iverilog -g2012 -Wportbind -DCJ_SYNTH_MACROS -I $(CJ_ROOT)/rtl/include -o $(NETLIST_SIM_DIR)/rtl.vvp \
	  $(macro_models) $(hdlc_egr_rtl) $(netlist_bench) \
	  > $(NETLIST_SIM_DIR)/rtl_build.log 2>&1 || { cat $(NETLIST_SIM_DIR)/rtl_build.log; exit 1; }
	! grep dangling $(NETLIST_SIM_DIR)/rtl_build.log
	vvp -n $(NETLIST_SIM_DIR)/rtl.vvp +cj_ram_random > $(NETLIST_SIM_DIR)/rtl.log
	tail -n 3 $(NETLIST_SIM_DIR)/rtl.log
	grep -qx PASS $(NETLIST_SIM_DIR)/rtl.log
	iverilog -g2012 -Wportbind -I $(CJ_ROOT)/rtl/include -o $(NETLIST_SIM_DIR)/netlist.vvp \
	  $(cell_models) $(macro_models) $(NETLIST_SIM_NETLIST) $(netlist_bench) \
	  > $(NETLIST_SIM_DIR)/netlist_build.log 2>&1 || { cat $(NETLIST_SIM_DIR)/netlist_build.log; exit 1; }
	! grep dangling $(NETLIST_SIM_DIR)/netlist_build.log
	vvp -n $(NETLIST_SIM_DIR)/netlist.vvp +cj_ram_random > $(NETLIST_SIM_DIR)/netlist.log
	echo "netlist $(NETLIST_SIM_NETLIST)"
	tail -n 3 $(NETLIST_SIM_DIR)/netlist.log
	grep -qx PASS $(NETLIST_SIM_DIR)/netlist.log

# BLOCK CHECKS
# The block checks take the unit netlists and the top-level shell of the
# last synth-top-hier in SYN_BUILD. The assembled block (about 2.7 million cells)
# does not fit in the 10 GB that a build may take here (NETLIST_SIM_MEM_KB).
# Icarus ran out of it after 42 s of compiling the block, and Verilator
# needs about 16 KB per cell. The checks therefore run on mixes made by
# assemble_sim.py, the shell with some units as netlists and the others as
# RTL at their default parameters:
#   netlist-sim-reset-<unit>  each unit netlist in turn, in Icarus
#   netlist-sim-loopback      the units of NETLIST_SIM_LOOPBACK_UNITS, in Verilator
# The cj_link netlist is built with LINK 0, so in a mix it stands for link 0
# alone and links 1 to 3 stay RTL. The RTL links also run at LINK 0, as in
# the assembled block, so every link takes the table writes of link 0 and a
# test may use link 0 only. The loopback mix holds the cj_prs netlist
# (285,276 cells), which took 5.9 GB and 46 minutes to build on two cores.
# Larger mixes were not tried. netlist-sim-block-reset and
# netlist-sim-block-loopback run the same checks on the whole block, for a
# machine with more memory.
NETLIST_SIM_MEM_KB ?= 10000000
NETLIST_SIM_LOOPBACK_UNITS ?= cj_prs
BLOCK_NETLIST ?= $(HIER_DIR)/cj_roe_top_hier.v
shell_netlist = $(call result_dir,cj_roe_top_shell)/1_2_yosys.v
rtl_files = $(subst $${CJ_ROOT},$(CJ_ROOT),$(filter-out +incdir%,$(shell cat $(CJ_ROOT)/rtl/cj_roe_top.f)))
reset_bench = $(CJ_ROOT)/dv/tb/tb_top_reset_gl.sv
top_bench = +incdir+$(CJ_ROOT)/dv/tb $(CJ_ROOT)/dv/tb/cj_tb_pkg.sv $(CJ_ROOT)/dv/tb/tb_top.sv
unit_netlists = $(foreach unit,$(1),--unit $(unit)=$(call result_dir,$(unit))/1_2_yosys.v)
unit_rtl = $(filter-out $(addprefix $(CJ_ROOT)/rtl/,$(addsuffix .v,cj_roe_top $(filter-out cj_link,$(1)))),$(rtl_files))

.PHONY: netlist-sim-hdlc-egr netlist-sim-loopback netlist-sim-block-reset netlist-sim-block-loopback
.PHONY: $(addprefix netlist-sim-reset-,$(HIER_UNITS)) netlist-sim-cells

# The timing part of the PDK models (specify blocks and delayed inputs) is
# left out, because Icarus and Verilator skip it anyway and it costs memory.
# Verilator gets two-state flops and latches in place of the UDPs.
netlist-sim-cells:
	test $(words $(cell_models)) -eq 5 && test $(words $(macro_models)) -eq 4
	python3 strip_cell_timing.py --out $(NETLIST_SIM_DIR)/cells $(cell_models)
	python3 strip_cell_timing.py --udps two-state --out $(NETLIST_SIM_DIR)/cells_2state $(cell_models)

# Icarus, idle inputs, both resets held 40 cycles, every control output
# known in the 600 cycles after
$(addprefix netlist-sim-reset-,$(HIER_UNITS)): netlist-sim-reset-%: netlist-sim-cells
	test -f $(shell_netlist) && test -f $(call result_dir,$*)/1_2_yosys.v
	rm -rf $(NETLIST_SIM_DIR)/reset_$* && mkdir -p $(NETLIST_SIM_DIR)/reset_$*
	python3 assemble_sim.py --shell $(shell_netlist) --link0-only $(call unit_netlists,$*) \
	  --out $(NETLIST_SIM_DIR)/reset_$*/top.v
	$(call reset_run,$(NETLIST_SIM_DIR)/reset_$*,$(NETLIST_SIM_DIR)/reset_$*/top.v $(call unit_rtl,$*))

netlist-sim-block-reset: netlist-sim-cells
	test -f $(BLOCK_NETLIST)
	! grep -q ' missing ' $(HIER_DIR)/units.txt
	rm -rf $(NETLIST_SIM_DIR)/block_reset && mkdir -p $(NETLIST_SIM_DIR)/block_reset
	$(call reset_run,$(NETLIST_SIM_DIR)/block_reset,$(BLOCK_NETLIST))

define reset_run
	ulimit -v $(NETLIST_SIM_MEM_KB); /usr/bin/time -f "build %e s, %M KB" \
	  iverilog -g2012 -Wportbind -DCJ_SYNTH_MACROS -I $(CJ_ROOT)/rtl/include -s tb_top_reset_gl -o $(1)/sim.vvp \
	  $(NETLIST_SIM_DIR)/cells/*.v $(macro_models) $(2) $(reset_bench) \
	  > $(1)/build.log 2>&1 || { tail -n 30 $(1)/build.log; exit 1; }
	! grep dangling $(1)/build.log
	ulimit -v $(NETLIST_SIM_MEM_KB); /usr/bin/time -f "run %e s, %M KB" \
	  vvp -n $(1)/sim.vvp +cj_ram_random > $(1)/sim.log 2>&1 || { tail -n 30 $(1)/sim.log; exit 1; }
	tail -n 1 $(1)/build.log
	tail -n 6 $(1)/sim.log
	grep -qx PASS $(1)/sim.log
endef

# Verilator, the loopback test of tb_top on link 0, with the pcap check of
# dv/tests.txt. The bound checkers of dv/sva/ read unit internals, so they
# are left out. The RTL units are built as in make test.
netlist-sim-loopback: netlist-sim-cells
	test -f $(shell_netlist)
	$(foreach unit,$(NETLIST_SIM_LOOPBACK_UNITS),test -f $(call result_dir,$(unit))/1_2_yosys.v;)
	rm -rf $(NETLIST_SIM_DIR)/loopback && mkdir -p $(NETLIST_SIM_DIR)/loopback
	python3 assemble_sim.py --shell $(shell_netlist) --link0-only \
	  $(call unit_netlists,$(NETLIST_SIM_LOOPBACK_UNITS)) --out $(NETLIST_SIM_DIR)/loopback/top.v
	$(call loopback_run,$(NETLIST_SIM_DIR)/loopback,$(NETLIST_SIM_DIR)/loopback/top.v \
	  $(call unit_rtl,$(NETLIST_SIM_LOOPBACK_UNITS)))

netlist-sim-block-loopback: netlist-sim-cells
	test -f $(BLOCK_NETLIST)
	! grep -q ' missing ' $(HIER_DIR)/units.txt
	rm -rf $(NETLIST_SIM_DIR)/block_loopback && mkdir -p $(NETLIST_SIM_DIR)/block_loopback
	$(call loopback_run,$(NETLIST_SIM_DIR)/block_loopback,$(BLOCK_NETLIST))

define loopback_run
	ulimit -v $(NETLIST_SIM_MEM_KB); /usr/bin/time -f "build %e s, %M KB" \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --unroll-count 4 \
	  -O2 --x-assign unique --x-initial unique -CFLAGS -O1 -j 2 -I$(CJ_ROOT)/rtl/include \
	  --Mdir $(1)/obj --top-module tb_top -o tb_top \
	  $(NETLIST_SIM_DIR)/cells_2state/*.v $(macro_models) $(2) $(top_bench) \
	  > $(1)/build.log 2>&1 || { tail -n 30 $(1)/build.log; exit 1; }
	$(1)/obj/tb_top +TEST=loopback +PCAP_DIR=$(1) > $(1)/sim.log 2>&1 || { tail -n 30 $(1)/sim.log; exit 1; }
	$(or $(PYTHON),python3) $(CJ_ROOT)/dv/scripts/roe_pcap_check.py \
	  $(1)/loopback_port0.pcap $(1)/loopback_port1.pcap >> $(1)/sim.log 2>&1 || { tail -n 30 $(1)/sim.log; exit 1; }
	tail -n 1 $(1)/build.log
	tail -n 12 $(1)/sim.log
	grep -qx PASS $(1)/sim.log
endef

clean:
	rm -rf $(SYN_BUILD)
