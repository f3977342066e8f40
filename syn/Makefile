CJ_ROOT ?= $(abspath ..)
NUM_CORES ?= 4
SYN_BUILD ?= $(CJ_ROOT)/build/syn

SYNTH_TOP := cj_roe_top
PNR_UNITS ?= cj_link cj_sch cj_prs cj_reg

ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must point at the OpenROAD-flow-scripts flow folder)
endif

# Yosys's abc can hang on a long TMPDIR, so a short one is forced.
orfs = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(SYN_BUILD)/$(1) \
	CJ_ROOT=$(CJ_ROOT) CJ_TOP=$(1) NUM_CORES=$(NUM_CORES)

result_dir = $(SYN_BUILD)/$(1)/results/asap7/$(1)/base

.PHONY: synth pnr $(addprefix pnr-,$(PNR_UNITS)) clean

# SYNTHESIS AND WC TIMING
synth:
	mkdir -p $(SYN_BUILD)/$(SYNTH_TOP)
	$(call orfs,$(SYNTH_TOP)) synth
	$(call orfs,$(SYNTH_TOP)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' > $(SYN_BUILD)/$(SYNTH_TOP)/wc_libs.txt
	CJ_WC_LIBS="$$(cat $(SYN_BUILD)/$(SYNTH_TOP)/wc_libs.txt)" \
	CJ_NETLIST=$(call result_dir,$(SYNTH_TOP))/1_2_yosys.v \
	CJ_SDC=$(CURDIR)/constraint.sdc \
	CJ_REPORT_DIR=$(SYN_BUILD) \
	DESIGN_NAME=$(SYNTH_TOP) \
	sta -no_splash -exit sta_wc.tcl 2>&1 | tee $(SYN_BUILD)/sta_wc.log
	cat $(SYN_BUILD)/wc_summary.rpt $(SYN_BUILD)/unit_area.rpt

# PLACE AND ROUTE, UNIT BY UNIT
pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	mkdir -p $(SYN_BUILD)/$*
	$(call orfs,$*) finish

clean:
	rm -rf $(SYN_BUILD)
