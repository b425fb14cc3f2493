# SYNTHESIS AND LAYOUT
FLOW_HOME ?= /opt/orfs/flow
SYN_TOP   ?= kd_top_poll
SYN_CORES ?= 4
SYN_WORK  = $(abspath $(or $(BUILD),build))/syn

# LAYOUT SIZES
# The polling build is about 215,000 cells, and kd_reg and kd_rpt do not shrink with the link
# count, so the layout is run unit by unit at half the links and ONUs.
PNR_UNITS ?= kd_ctx kd_rpt kd_alloc kd_tl kd_gq kd_cfg kd_disc kd_reg

PNR_PARAMS_kd_ctx   = NLINK 128 NONU 64
PNR_PARAMS_kd_rpt   = NLINK 128
PNR_PARAMS_kd_alloc = NLINK 128
PNR_PARAMS_kd_gq    = DEPTH 16
PNR_PARAMS_kd_cfg   = NLINK 128 NONU 64
PNR_PARAMS_kd_disc  = NLINK 128
PNR_PARAMS_kd_reg   = NLINK 128 NONU 64

# The flow's own make must not see this Makefile's flags or overrides.
syn_flow = cd $(SYN_WORK) && env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS TMPDIR=/tmp \
           make -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           WORK_HOME=$(SYN_WORK) \
           DESIGN_NAME=$(1) \
           NUM_CORES=$(SYN_CORES)

syn_report = $(call syn_flow,$(1)) RUN_SCRIPT=$(CURDIR)/syn/report.tcl RUN_LOG_NAME_STEM=kd_report run

.PHONY: synth pnr

# Every run starts clean because the flow does not see edits to included files such as kd_defs.vh.

# FULL-SIZE SYNTHESIS
synth:
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/$(SYN_TOP)_synth.rpt
	@echo "synth: $(SYN_TOP) at full size, slow corner"
	@$(call syn_flow,$(SYN_TOP)) FLOW_VARIANT=full clean_synth > $(SYN_WORK)/$(SYN_TOP)_synth.log 2>&1
	@$(call syn_flow,$(SYN_TOP)) FLOW_VARIANT=full synth >> $(SYN_WORK)/$(SYN_TOP)_synth.log 2>&1 || { \
	  tail -n 30 $(SYN_WORK)/$(SYN_TOP)_synth.log; echo "synth failed, see $(SYN_WORK)/$(SYN_TOP)_synth.log"; exit 1; }
	@$(call syn_report,$(SYN_TOP)) FLOW_VARIANT=full KD_STAGE=synth \
	  KD_REPORT=$(SYN_WORK)/$(SYN_TOP)_synth.rpt >> $(SYN_WORK)/$(SYN_TOP)_synth.log 2>&1 || true
	@grep -q "^worst setup slack" $(SYN_WORK)/$(SYN_TOP)_synth.rpt 2> /dev/null || { \
	  echo "no slack line in the timing report, see $(SYN_WORK)/$(SYN_TOP)_synth.log"; exit 1; }
	@grep -E "^(worst setup slack|cells)" $(SYN_WORK)/$(SYN_TOP)_synth.rpt

# LAYOUT OF ONE UNIT
define pnr_unit
{ echo "pnr: $(1) with $(or $(PNR_PARAMS_$(1)),default parameters)"; \
  rm -f $(SYN_WORK)/$(1)_pnr.rpt; \
  $(call syn_flow,$(1)) FLOW_VARIANT=reduced clean_all > $(SYN_WORK)/$(1)_pnr.log 2>&1; \
  $(call syn_flow,$(1)) FLOW_VARIANT=reduced "VERILOG_TOP_PARAMS=$(PNR_PARAMS_$(1))" finish \
    >> $(SYN_WORK)/$(1)_pnr.log 2>&1 && \
  $(call syn_report,$(1)) FLOW_VARIANT=reduced KD_STAGE=final \
    KD_REPORT=$(SYN_WORK)/$(1)_pnr.rpt >> $(SYN_WORK)/$(1)_pnr.log 2>&1; \
  grep -E "^(worst|cells|macros|unrouted|drc|result)" $(SYN_WORK)/$(1)_pnr.rpt 2> /dev/null; \
  grep -q "^result pass" $(SYN_WORK)/$(1)_pnr.rpt 2> /dev/null || { \
    echo "pnr of $(1) failed, see $(SYN_WORK)/$(1)_pnr.log"; false; }; }
endef

# REDUCED-SIZE LAYOUT
# Outside CI. Every unit is attempted, and the target fails if any of them failed.
pnr:
	@mkdir -p $(SYN_WORK)
	@status=0; \
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit,$(unit)) || status=1;) \
	exit $$status
