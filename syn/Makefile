CJ_ROOT ?= $(abspath ..)
NUM_CORES ?= 4
SYN_BUILD ?= $(CJ_ROOT)/build/syn

# The whole top level needs more than 20 GB in yosys, so synthesis is run
# unit by unit by default. SYNTH_UNITS=cj_roe_top runs it whole.
SYNTH_UNITS ?= cj_link cj_sch cj_prs cj_reg
PNR_UNITS ?= cj_link cj_sch cj_prs cj_reg

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must point at the OpenROAD-flow-scripts flow folder)
endif

# Yosys's abc can hang on a long TMPDIR, so a short one is forced. The flow
# runs its yosys recipe twice under a parallel make, so it gets -j1.
orfs = env TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(SYN_BUILD)/$(1) \
	CJ_ROOT=$(CJ_ROOT) CJ_TOP=$(1) NUM_CORES=$(NUM_CORES)

result_dir = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base

.PHONY: synth pnr clean
.PHONY: $(addprefix synth-,$(SYNTH_UNITS)) $(addprefix pnr-,$(PNR_UNITS))

# SYNTHESIS AND WC TIMING
synth: $(addprefix synth-,$(SYNTH_UNITS))
	cat $(foreach unit,$(SYNTH_UNITS),$(SYN_BUILD)/$(unit)/wc_summary.rpt)

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	mkdir -p $(SYN_BUILD)/$*
	$(call orfs,$*) synth
	$(call orfs,$*) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_BUILD)/$*/wc_libs.txt
	CJ_WC_LIBS="$$(cat $(SYN_BUILD)/$*/wc_libs.txt)" \
	CJ_NETLIST=$(call result_dir,$*)/1_2_yosys.v \
	CJ_SDC=$(CURDIR)/constraint.sdc \
	CJ_REPORT_DIR=$(SYN_BUILD)/$* \
	DESIGN_NAME=$* \
	sta -no_splash -exit sta_wc.tcl > $(SYN_BUILD)/$*/sta_wc.log 2>&1

# PLACE AND ROUTE, UNIT BY UNIT
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	mkdir -p $(SYN_BUILD)/$*
	$(call orfs,$*) finish

clean:
	rm -rf $(SYN_BUILD)
