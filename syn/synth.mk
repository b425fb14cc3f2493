# SYNTHESIS AND LAYOUT
FLOW_HOME ?= /opt/orfs/flow
SYN_TOP   ?= kd_top_poll
SYN_CORES ?= 4
SYN_WORK  = $(abspath $(or $(BUILD),build))/syn

# SYN_HIER=1 keeps every submodule above the platform's keep size (1,000 NAND2 equivalents in
# ASAP7, so wiring-only modules such as kd_core dissolve) and lists its own cells and area.
# SYN_PARAMS sets top parameters (for example NLINK 64) and SYN_DEFINES adds defines (for
# example -DKD_RAM_FLOP_BITS=1024).
SYN_HIER    ?= 0
SYN_PARAMS  ?=
SYN_DEFINES ?=

# LAYOUT SIZES
# The framed build synthesizes to about 748,000 cells and kd_fair alone to over 400,000, so the
# layout is run unit by unit. kd_fair is laid out with a 16-entry table, kd_gq with 16 entries
# and kd_map with a 128-window store. kd_ctx runs at a quarter of the links and ONUs, kd_reg,
# kd_rpt, kd_alloc and kd_bmon at an eighth of the links (kd_bmon with a 64-window list), and
# kd_disc, kd_cfg and kd_stat at half. kd_reg and kd_alloc keep about 36,000 and 40,000 cells
# at that size, because most of their logic does not follow the link count.
PNR_UNITS ?= kd_reg kd_ctx kd_rpt kd_fair kd_alloc kd_tl kd_gq kd_map kd_frame kd_disc kd_bmon \
             kd_cfg kd_stat

PNR_PARAMS_kd_reg   = NLINK 32 NONU 16
PNR_PARAMS_kd_ctx   = NLINK 64 NONU 32
PNR_PARAMS_kd_rpt   = NLINK 32
PNR_PARAMS_kd_fair  = NLINK 16
PNR_PARAMS_kd_alloc = NLINK 32
PNR_PARAMS_kd_gq    = DEPTH 16
PNR_PARAMS_kd_map   = STORE 128
PNR_PARAMS_kd_disc  = NLINK 128
PNR_PARAMS_kd_bmon  = NLINK 32 DEPTH 64
PNR_PARAMS_kd_cfg   = NLINK 128 NONU 64
PNR_PARAMS_kd_stat  = NLINK 128

# The RAM flop limit of kd_ctx is cut by its size factor of four, so its link and ONU arrays stay
# macros as at full size. At the default limit they fall into flops and the unit grows from
# 24,495 cells to 82,415.
PNR_DEFINES_kd_ctx = -DKD_RAM_FLOP_BITS=1024

# KD_CTX FLOORPLAN
# The six macros of kd_ctx are placed by hand and its clock pin is fixed at the middle of the
# right edge. The macros set a core 168 um wide, in which the macro placer left every macro
# clock pin on the die edge and the pin placer put clk in a corner, so the clock arrived up to
# 490 ps late at WC and hold repair ran out of buffers. With both fixed the latency is 384 ps
# and hold closes at CTS with 3,118 buffers.
PNR_VARS_kd_ctx = MACRO_PLACEMENT_TCL=$(CURDIR)/syn/kd_ctx_macros.tcl \
                  IO_CONSTRAINTS=$(CURDIR)/syn/kd_ctx_pins.tcl

# VERTICAL PIN LAYERS
# A pin-limited core is mostly empty, yet detailed routing time grows with its area. Such a unit
# also takes vertical pins on M3, which cuts its core side by a third (kd_tl from 121.8 um to
# 81.4 um).
PNR_PINS_VER_kd_disc = M3 M5 M7
PNR_PINS_VER_kd_tl   = M3 M5 M7
PNR_PINS_VER_kd_rpt  = M3 M5 M7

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
empty :=
space := $(empty) $(empty)
# A hierarchical or reduced run has its own variant and report, so it never replaces the
# flat full-size figures.
syn_suffix  = $(strip $(SYN_PARAMS) $(patsubst -D%,%,$(subst =,_,$(SYN_DEFINES))))
syn_variant = $(if $(filter 1,$(SYN_HIER)),hier,full)$(if $(syn_suffix),_$(subst $(space),_,$(syn_suffix)))
syn_name    = $(SYN_TOP)$(if $(filter full,$(syn_variant)),,_$(syn_variant))
syn_stat    = $(SYN_WORK)/reports/asap7/$(SYN_TOP)/$(syn_variant)/synth_stat.txt

synth:
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/$(syn_name)_synth.rpt
	@echo "synth: $(SYN_TOP) $(if $(SYN_PARAMS),with $(SYN_PARAMS),at full size)$(if $(SYN_DEFINES), and $(SYN_DEFINES)), slow corner$(if $(filter 1,$(SYN_HIER)), hierarchy kept)"
	@$(call syn_flow,$(SYN_TOP)) FLOW_VARIANT=$(syn_variant) clean_synth > $(SYN_WORK)/$(syn_name)_synth.log 2>&1
	@$(call syn_flow,$(SYN_TOP)) FLOW_VARIANT=$(syn_variant) SYNTH_HIERARCHICAL=$(SYN_HIER) \
	  "VERILOG_TOP_PARAMS=$(SYN_PARAMS)" "VERILOG_DEFINES=-DKD_ASAP7 $(SYN_DEFINES)" synth \
	  >> $(SYN_WORK)/$(syn_name)_synth.log 2>&1 || { \
	  tail -n 30 $(SYN_WORK)/$(syn_name)_synth.log; echo "synth failed, see $(SYN_WORK)/$(syn_name)_synth.log"; exit 1; }
	@$(call syn_report,$(SYN_TOP)) FLOW_VARIANT=$(syn_variant) KD_STAGE=synth \
	  KD_REPORT=$(SYN_WORK)/$(syn_name)_synth.rpt >> $(SYN_WORK)/$(syn_name)_synth.log 2>&1 || true
	@grep -q "^worst setup slack" $(SYN_WORK)/$(syn_name)_synth.rpt 2> /dev/null || { \
	  echo "no slack line in the timing report, see $(SYN_WORK)/$(syn_name)_synth.log"; exit 1; }
	@grep -E "^(worst setup slack|cells|macros|area)" $(SYN_WORK)/$(syn_name)_synth.rpt
	@$(if $(filter 1,$(SYN_HIER)),awk -f syn/module_stat.awk $(syn_stat) | tee -a $(SYN_WORK)/$(syn_name)_synth.rpt)

# LAYOUT OF ONE UNIT
# PNR_STOP=grt ends a run after global routing, so that the detailed routes of large units,
# which need 7 to 12 GB each, can be started one at a time. PNR_RESUME=1 goes on from the last
# finished stage instead of starting clean, and is only for a run of the same RTL and settings,
# because the flow does not see edits to included files.
PNR_STOP   ?= finish
PNR_RESUME ?= 0

define pnr_unit
{ echo "pnr: $(1) with $(or $(PNR_PARAMS_$(1)),default parameters)$(if $(PNR_DEFINES_$(1)), and $(PNR_DEFINES_$(1)))$(if $(filter 1,$(PNR_RESUME)), resumed)"; \
  rm -f $(SYN_WORK)/$(1)_pnr.rpt; \
  $(if $(filter 1,$(PNR_RESUME)),,$(call syn_flow,$(1)) FLOW_VARIANT=reduced clean_all > $(SYN_WORK)/$(1)_pnr.log 2>&1;) \
  $(call syn_flow,$(1)) FLOW_VARIANT=reduced "VERILOG_TOP_PARAMS=$(PNR_PARAMS_$(1))" \
    "VERILOG_DEFINES=-DKD_ASAP7 $(PNR_DEFINES_$(1))" \
    $(if $(PNR_PINS_VER_$(1)),"KD_PIN_LAYERS_VER=$(PNR_PINS_VER_$(1))") \
    $(PNR_VARS_$(1)) $(PNR_STOP) \
    >> $(SYN_WORK)/$(1)_pnr.log 2>&1 && \
  $(if $(filter-out finish,$(PNR_STOP)),{ echo "pnr: $(1) stopped after $(PNR_STOP)"; false; } &&) \
  $(call syn_report,$(1)) FLOW_VARIANT=reduced KD_STAGE=final \
    KD_REPORT=$(SYN_WORK)/$(1)_pnr.rpt >> $(SYN_WORK)/$(1)_pnr.log 2>&1; \
  grep -E "^(worst|cells|macros|area|routed|unrouted|drc|result)" $(SYN_WORK)/$(1)_pnr.rpt 2> /dev/null; \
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

# GATE-LEVEL CHECK
# Outside CI. The whole polling build is synthesized at 32 links, 16 ONUs and an 8-entry GATE
# queue, because the full netlist is past 800,000 cells and too slow to compile and simulate.
# The testbench keeps its 256-link model, so the test must stay on links and ONUs below those
# sizes.
# The flop limit of the RAM wrappers is cut by the same factor of eight, so every array that is
# a macro at full size stays a macro.
# Every unit above the platform's keep size stays a module of its own, which names each unit's
# cells in the netlist. Nothing times this netlist, so it is mapped with the area script of ABC.
GLS_PARAMS  = NLINK 32 NONU 16 GQ_DEPTH 8
GLS_DEFINES = -DKD_ASAP7 -DKD_RAM_FLOP_BITS=512
GLS_TEST    = link_add
GLS_SEED    = 1
GLS_WORK    = $(abspath $(or $(BUILD),build))/gls
GLS_NETLIST = $(SYN_WORK)/results/asap7/kd_top_poll/gls/1_2_yosys.v
GLS_ASSIGN  = $(GLS_WORK)/kd_top_poll_assign.v
CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_GATES   = $(filter-out $(wildcard $(CELL_DIR)/*SEQ*.v),$(wildcard $(CELL_DIR)/*RVT*.v))
GLS_MODELS  = dv/gls/kd_gls_macros.v

# Verilator reads the netlist with every gate rewritten as an assignment and every flop as an
# always block (dv/gls/kd_gls_assign), because its inlining of cell instances grows faster than
# the netlist. kd_fair_table alone (56,000 cells) took 104 s and 1.2 GB as instances, 43 s and
# 0.45 GB as assignments. The netlist is then compiled on its own into a library that carries
# the top's name, so that no Verilator run holds both the netlist (2.8 GB) and the testbench.
# Icarus reads the same rewritten netlist, which it builds in 2.5 GB against 3.9 GB with the
# vendor cell models. The operators keep the X tables of the and, or and not primitives, and the
# flops differ from the vendor UDPs only at an unknown clock edge, which the reset bench never
# drives.
GLS_VFLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique

.PHONY: gls

gls:
	@mkdir -p $(SYN_WORK) $(GLS_WORK)
	@echo "gls: synthesize kd_top_poll with $(GLS_PARAMS), units kept"
	@$(call syn_flow,kd_top_poll) FLOW_VARIANT=gls clean_synth > $(GLS_WORK)/synth.log 2>&1
	@$(call syn_flow,kd_top_poll) FLOW_VARIANT=gls "VERILOG_TOP_PARAMS=$(GLS_PARAMS)" \
	  "VERILOG_DEFINES=$(GLS_DEFINES)" ABC_AREA=1 SYNTH_HIERARCHICAL=1 synth \
	  >> $(GLS_WORK)/synth.log 2>&1 || { echo "gls synthesis failed, see $(GLS_WORK)/synth.log"; exit 1; }
	@dv/gls/kd_gls_assign $(GLS_ASSIGN) $(GLS_NETLIST) $(GLS_GATES) > $(GLS_WORK)/assign.log 2>&1 || { \
	  cat $(GLS_WORK)/assign.log; exit 1; }
	@echo "gls: reset from X in Icarus"
	@iverilog -g2012 -Irtl -o $(GLS_WORK)/reset.vvp dv/gls/kd_gls_reset_tb.v $(GLS_MODELS) \
	  $(GLS_ASSIGN) > $(GLS_WORK)/reset_build.log 2>&1 || { \
	  echo "Icarus build failed, see $(GLS_WORK)/reset_build.log"; exit 1; }
	@vvp -n $(GLS_WORK)/reset.vvp > $(GLS_WORK)/reset.log 2>&1 || true
	@grep -q "^TEST PASSED gls_reset" $(GLS_WORK)/reset.log || { \
	  grep -E "clock|FAILED" $(GLS_WORK)/reset.log | head -20; echo "gls reset failed, see $(GLS_WORK)/reset.log"; exit 1; }
	@echo "TEST PASSED gls_reset"
	@echo "gls: $(GLS_TEST) $(GLS_SEED) on the netlist in Verilator"
	@rm -rf $(GLS_WORK)/dut $(GLS_WORK)/tb
	@$(VERILATOR) --cc $(GLS_VFLAGS) --lib-create kd_top_poll --prefix Vkd_gls_dut -Mdir $(GLS_WORK)/dut \
	  --top-module kd_top_poll $(GLS_ASSIGN) $(GLS_MODELS) > $(GLS_WORK)/dut_build.log 2>&1 || { \
	  grep -E "%Error" $(GLS_WORK)/dut_build.log | head -20; echo "gls netlist build failed, see $(GLS_WORK)/dut_build.log"; exit 1; }
	@$(MAKE) --no-print-directory -j $(NPROC) -C $(GLS_WORK)/dut -f Vkd_gls_dut.mk $(VOPT) libkd_top_poll.a \
	  >> $(GLS_WORK)/dut_build.log 2>&1 || { echo "gls netlist compile failed, see $(GLS_WORK)/dut_build.log"; exit 1; }
	@$(VERILATOR) --cc --exe --main --timing --assert $(GLS_VFLAGS) -Irtl -Idv/tb +define+KD_GLS \
	  -Mdir $(GLS_WORK)/tb -o Vkd_tb --top-module kd_tb $(GLS_WORK)/dut/kd_top_poll.sv \
	  $(GLS_WORK)/dut/libkd_top_poll.a $(TB_SRC) > $(GLS_WORK)/tb_build.log 2>&1 || { \
	  grep -E "%Error" $(GLS_WORK)/tb_build.log | head -20; echo "gls testbench build failed, see $(GLS_WORK)/tb_build.log"; exit 1; }
	@$(MAKE) --no-print-directory -j $(NPROC) -C $(GLS_WORK)/tb -f Vkd_tb.mk $(VOPT) Vkd_tb \
	  >> $(GLS_WORK)/tb_build.log 2>&1 || { echo "gls testbench compile failed, see $(GLS_WORK)/tb_build.log"; exit 1; }
	@$(GLS_WORK)/tb/Vkd_tb +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) +verilator+rand+reset+2 \
	  > $(GLS_WORK)/$(GLS_TEST).log 2>&1 || true
	@grep -q "^TEST PASSED $(GLS_TEST)" $(GLS_WORK)/$(GLS_TEST).log || { \
	  tail -n 20 $(GLS_WORK)/$(GLS_TEST).log; echo "gls test failed, see $(GLS_WORK)/$(GLS_TEST).log"; exit 1; }
	@echo "TEST PASSED $(GLS_TEST) (gate level)"
