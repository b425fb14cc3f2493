SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

# TOOLS
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
RUMUR     ?= rumur
NPROC     := $(shell nproc 2>/dev/null || echo 2)
BUILD     ?= build

# SELECTION
LINT_BUILDS  := poll frame    # one rtl/kd_<build>.f and top kd_top_<build> each
UNIT_BENCHES := tl gq fair bmon disc_win disc_range map frame stat   # dv/unit/<unit>/ with top kd_<unit>_tb
MUTANT_UNITS := kd_ctx kd_cfg kd_disc kd_rpt kd_reg kd_tl kd_gq kd_alloc kd_fair kd_bmon kd_stat kd_map  # units whose rows of dv/mutants.tsv run in CI

# COMPILER CACHE
# Two mutants of one bench differ in two lines, so most of the generated C++ of the second comes
# from the cache. Every mutant folder lies under this one, which is why the base is kept from the
# first make.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE          := ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

TEST_TIMEOUT   ?= 900
MUTANT_TIMEOUT ?= 600
export TEST_TIMEOUT MUTANT_TIMEOUT

# FILE LISTS
POLL_F    := rtl/kd_poll.f
POLL_RTL  := $(shell cat $(POLL_F) 2>/dev/null)
FRAME_F   := rtl/kd_frame.f
FRAME_RTL := $(shell cat $(FRAME_F) 2>/dev/null)
COMMON_RTL := $(wildcard rtl/kd_ram_sp.v rtl/kd_ram_1r1w.v rtl/kd_fifo.v)
unit_rtl = $(COMMON_RTL) $(wildcard rtl/kd_$(1).v rtl/kd_$(1)_*.v)
checkers = $(wildcard $(patsubst rtl/%.v,dv/checkers/%_chk.sv,$(1)))

VLT := rtl/kd_lint.vlt

# LINT FLAGS
SLANG_FLAGS := -Irtl -Wextra -Werror -q

# SIMULATION FLAGS
# Verilator only writes the C++ here, and the compile runs as a sub-make under this make's job
# server, so parallel bench builds share NPROC slots. Output groups are off so that every root
# file keeps its own object, which is what lets ccache reuse most of a mutant build.
VFLAGS := --cc --exe --main --timing -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --output-groups 0 \
          -Irtl -Idv/checkers -Idv/tb -y rtl

CLASS_GROUPS := 4   # compile units for the class files of a bench, see scripts/tidy_verilated

# The __Slow files hold construction and initial code that runs once, so they are compiled
# without optimization.
VOPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: ci lint test elab model mutants benches clean check-files check-poll-files check-frame-files coverage

# FILE CHECK
# Make would otherwise skip a missing source and reuse an old binary.
check-files: $(foreach b,$(LINT_BUILDS),check-$(b)-files)

check-poll-files:
	@test -f $(POLL_F) || { echo "missing $(POLL_F)"; exit 1; }
	@missing=0; for f in $(POLL_RTL) rtl/kd_defs.vh $(VLT); do \
	  [ -f $$f ] || { echo "missing $$f"; missing=1; }; done; exit $$missing

check-frame-files:
	@test -f $(FRAME_F) || { echo "missing $(FRAME_F)"; exit 1; }
	@missing=0; for f in $(FRAME_RTL) rtl/kd_defs.vh $(VLT); do \
	  [ -f $$f ] || { echo "missing $$f"; missing=1; }; done; exit $$missing

# LINT
# Both builds are linted even when the first fails.
lint:
	@-$(MAKE) --no-print-directory check-files
	@status=0; for b in $(LINT_BUILDS); do \
	  echo "lint: verilator kd_top_$$b"; \
	  $(VERILATOR) --lint-only --quiet -Wall -Irtl $(VLT) -f rtl/kd_$$b.f --top-module kd_top_$$b || status=1; \
	  echo "lint: slang kd_top_$$b"; \
	  $(SLANG) $(SLANG_FLAGS) -f rtl/kd_$$b.f --top kd_top_$$b || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "lint passed"; else echo "lint failed"; fi; exit $$status

# ELABORATION
# syn/elab.ys holds the checks, and the top and its file list are read here.
elab:
	@-$(MAKE) --no-print-directory check-files
	@mkdir -p $(BUILD)/elab
	@status=0; for b in $(LINT_BUILDS); do \
	  echo "elab: yosys kd_top_$$b"; \
	  log=$(BUILD)/elab/elab_$$b.log; \
	  $(YOSYS) -l $$log -p "read_slang -Irtl -f rtl/kd_$$b.f --top kd_top_$$b; \
	    hierarchy -check -top kd_top_$$b; script syn/elab.ys" > /dev/null || { \
	    grep -E -A12 "ERROR|error:|Warning:|^Latches:" $$log | head -60; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "elab passed"; else echo "elab failed"; fi; exit $$status

# TEST BENCHES
# Every .sv of a bench folder is compiled, packages first, and .svh files are left to `include.
# A kd_<bench>.f in the folder replaces that list.
bench_src = $(if $(wildcard $(1)/$(2).f),-f $(1)/$(2).f,$(wildcard $(1)/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard $(1)/*.sv)))
TB_DEPS    := $(wildcard rtl/*.v rtl/*.vh dv/checkers/*.sv dv/tb/*) scripts/tidy_verilated

# Verilate and compile one bench: folder, top, options and sources. The compile joins the job
# server of a parallel make, or takes NPROC jobs of its own, and a failed build leaves no binary.
define verilate
	@rm -f $(1)/V$(2)
	@mkdir -p $(1)
	@echo "build: $(notdir $(1))"
	@$(VERILATOR) $(VFLAGS) $(3) $(VLT) -Mdir $(1) -o V$(2) --top-module $(2) $(4) > $(1)/build.log 2>&1 || { \
	  grep -E "%Error" $(1)/build.log | head -20; echo "build of $(notdir $(1)) failed, see $(1)/build.log"; exit 1; }
	@scripts/tidy_verilated $(1) V$(2) $(CLASS_GROUPS)
	+@$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(NPROC)) \
	  -C $(1) -f V$(2).mk $(VOPT) V$(2) >> $(1)/build.log 2>&1 || { \
	  grep -E "error" $(1)/build.log | head -20; echo "build of $(notdir $(1)) failed, see $(1)/build.log"; exit 1; }
endef

TB_SRC = $(call bench_src,dv/tb,kd_tb)

$(BUILD)/test/kd_tb/Vkd_tb: $(TB_DEPS) $(POLL_F)
	@test -f dv/tb/kd_tb.sv -o -f dv/tb/kd_tb.f || { echo "missing dv/tb/kd_tb.sv"; exit 1; }
	@$(MAKE) --no-print-directory check-poll-files
	$(call verilate,$(@D),kd_tb,,-f $(POLL_F) $(call checkers,$(POLL_RTL)) $(TB_SRC))

# The framed build uses the same testbench with its own DUT instance.
$(BUILD)/test/kd_tb_frame/Vkd_tb: $(TB_DEPS) $(FRAME_F)
	@test -f dv/tb/kd_tb.sv -o -f dv/tb/kd_tb.f || { echo "missing dv/tb/kd_tb.sv"; exit 1; }
	@$(MAKE) --no-print-directory check-frame-files
	$(call verilate,$(@D),kd_tb,+define+KD_FRAMED,-f $(FRAME_F) $(call checkers,$(FRAME_RTL)) $(TB_SRC))

# Every unit bench includes the shared error and result helpers from dv/unit.
UNIT_DEPS := $(wildcard dv/unit/*.svh)

define unit_bench
$(BUILD)/test/kd_$(1)_tb/Vkd_$(1)_tb: $(TB_DEPS) $(UNIT_DEPS) $(wildcard dv/unit/$(1)/*)
	@test -f dv/unit/$(1)/kd_$(1)_tb.sv -o -f dv/unit/$(1)/kd_$(1)_tb.f || { \
	  echo "missing dv/unit/$(1)/kd_$(1)_tb.sv"; exit 1; }
	@test -f rtl/kd_$(1).v || { echo "missing rtl/kd_$(1).v"; exit 1; }
	$$(call verilate,$$(@D),kd_$(1)_tb,-Idv/unit/$(1) -Idv/unit,$(call unit_rtl,$(1)) \
	  $(call checkers,$(call unit_rtl,$(1))) $(call bench_src,dv/unit/$(1),kd_$(1)_tb))
endef
$(foreach u,$(UNIT_BENCHES),$(eval $(call unit_bench,$(u))))

BENCH_BINS := $(BUILD)/test/kd_tb/Vkd_tb $(BUILD)/test/kd_tb_frame/Vkd_tb $(foreach u,$(UNIT_BENCHES),$(BUILD)/test/kd_$(u)_tb/Vkd_$(u)_tb)

benches: $(BENCH_BINS)

# REGRESSION
# The regression runs the coverage-instrumented benches, so one build and one run of the list
# serve both this target and the coverage report. Benches that fail to build are left without a
# binary, and the runner counts their tests as failed.
COV_BUILD   := $(BUILD)/coverage
COV_OFF     := $(abspath $(COV_BUILD))/dv_coverage_off.vlt
COV_FLAGS   := --coverage-line --coverage-user $(COV_OFF)
COV_VFLAGS  := $(VFLAGS) $(COV_FLAGS)

# Only the RTL is measured, so the testbench, its classes and the checkers get no line or branch
# points, while the checkers' cover properties are kept. The file is written here because a
# Verilator configuration cannot be given on the command line.
$(COV_OFF):
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' > $@

test: $(COV_OFF)
	@rm -f $(COV_BUILD)/test/summary.txt
	@-$(MAKE) -k -j $(NPROC) --no-print-directory benches BUILD=$(COV_BUILD) VFLAGS="$(COV_VFLAGS)"
	@COVERAGE_DATA=$(COV_BUILD)/data scripts/run_tests -j $(NPROC) $(COV_BUILD)/test $(UNIT_BENCHES)

# MURPHI MODELS
MODELS := $(wildcard model/*.m)

model:
	@command -v $(RUMUR) > /dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	@test -n "$(MODELS)" || { echo "no Murphi models in model/"; exit 1; }
	@mkdir -p $(BUILD)/model
	@status=0; for m in $(MODELS); do \
	  n=$$(basename $$m .m); echo "model: $$n"; \
	  if $(RUMUR) --output $(BUILD)/model/$$n.c $$m && \
	     cc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread && \
	     $(BUILD)/model/$$n > $(BUILD)/model/$$n.log 2>&1; then \
	    grep -A3 "State Space Explored" $(BUILD)/model/$$n.log | grep states || true; \
	  else \
	    grep -E "error|Assertion|Invariant|Deadlock" $(BUILD)/model/$$n.log | head -5 || true; \
	    echo "model $$n failed, trace in $(BUILD)/model/$$n.log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "model passed"; fi; exit $$status

# MUTANTS
# A mutant's test is judged against its verdict in the last regression, so make test must run
# first. The mutants are built without coverage and at -Og, so none of the objects of make test
# fit them. The first row of each bench compiles it in full, and the ccache counts show how much
# the other rows took from the cache.
mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit selected in MUTANT_UNITS, nothing run"; \
	else \
	  [ -z "$(OBJCACHE)" ] || ccache --zero-stats > /dev/null; \
	  status=0; NPROC=$(NPROC) scripts/mutant_run $(BUILD) $(COV_BUILD)/test $(MUTANT_UNITS) || status=1; \
	  [ -z "$(OBJCACHE)" ] || ccache --print-stats | awk -F'\t' \
	    '/^(direct|preprocessed)_cache_hit\t/ {hit += $$2} /^cache_miss\t/ {miss = $$2} \
	    END {printf "ccache in mutant builds: %d hits, %d misses\n", hit, miss}'; \
	  exit $$status; \
	fi

# FORMAL PROOFS
# sby returns non-zero for a failed, undecided, timed-out or broken proof, and each of these fails the target.
SBY    ?= sby
PROOFS := $(wildcard formal/*.sby)

.PHONY: formal
formal:
	@command -v $(SBY) > /dev/null || { echo "sby not found"; exit 1; }
	@command -v $(YOSYS) > /dev/null || { echo "$(YOSYS) not found"; exit 1; }
	@for s in yices-smt2 bitwuzla; do command -v $$s > /dev/null || { echo "$$s not found"; exit 1; }; done
	@test -n "$(PROOFS)" || { echo "no proofs in formal/"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@status=0; for p in $(PROOFS); do \
	  n=$$(basename $$p .sby); echo "formal: $$n"; \
	  if (cd $$(dirname $$p) && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$$n $$n.sby) > $(BUILD)/formal/$$n.log 2>&1; then \
	    grep -E "summary: (engine|successful)|DONE" $(BUILD)/formal/$$n.log | sed 's/^SBY *[0-9:]* //'; \
	  else \
	    grep -E "summary|DONE|ERROR|rror" $(BUILD)/formal/$$n.log | sed 's/^SBY *[0-9:]* //' | head -20; \
	    echo "proof $$n did not pass, log in $(BUILD)/formal/$$n.log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal passed"; else echo "formal failed"; fi; exit $$status

# COVERAGE
# --coverage-line gives line points (blocks, case items) and branch points (if, else and ?: arms).
# The report counts case items as branches too. Cover properties come from --coverage-user, and
# their list is read from the checkers. COV_REUSE=1 reports on the last regression instead of
# running it again, which is how CI calls this target.
VERILATOR_COVERAGE ?= verilator_coverage
COV_WAIVERS := dv/coverage_waivers.txt
COV_MIN     ?= 90
COV_REUSE   ?= 0

coverage:
	@status=0; \
	if [ "$(COV_REUSE)" != 1 ]; then $(MAKE) --no-print-directory test || status=1; fi; \
	rm -rf $(COV_BUILD)/report; \
	mkdir -p $(COV_BUILD)/report; \
	if ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1; then \
	  $(VERILATOR_COVERAGE) --write $(COV_BUILD)/report/coverage.dat $(COV_BUILD)/data/*.dat; \
	  $(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/report/coverage.info $(COV_BUILD)/report/coverage.dat; \
	  $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/report/annotated $(COV_BUILD)/report/coverage.dat > /dev/null; \
	fi; \
	scripts/coverage_report $(COV_BUILD)/report/coverage.dat $(COV_WAIVERS) $(COV_MIN) \
	  $(COV_BUILD)/test/summary.txt $(COV_BUILD)/data dv/checkers | tee $(COV_BUILD)/report/summary.txt || status=1; \
	if [ $$status -eq 0 ]; then echo "coverage passed"; else echo "coverage failed"; fi; exit $$status

# CI
# Lint, elab and the proofs are single-threaded, so they run beside the regression and the
# coverage report, and their output is shown after them. Every stage runs even after a failure.
# Each target's wall and CPU seconds (user plus system, children included) are kept by bash's
# time, and a figure that is missing fails the run. The regression summary is repeated last.
CI_SIDE    := lint elab formal
CI_TARGETS := test coverage $(CI_SIDE) mutants

ci:
	@mkdir -p $(BUILD)/ci
	@status=0; start=$$SECONDS; TIMEFORMAT='%R %U %S'; \
	rm -f $(BUILD)/ci/*; \
	for t in $(CI_SIDE); do \
	  { time { $(MAKE) --no-print-directory $$t > $(BUILD)/ci/$$t.log 2>&1 && rc=0 || rc=$$?; \
	    echo $$rc > $(BUILD)/ci/$$t.rc; }; } 2> $(BUILD)/ci/$$t.time & \
	done; \
	echo "== make test"; \
	{ time { $(MAKE) --no-print-directory test 2>&3 || { echo "make test failed"; status=1; }; }; } 3>&2 2> $(BUILD)/ci/test.time; \
	echo "== make coverage"; \
	{ time { $(MAKE) --no-print-directory coverage COV_REUSE=1 2>&3 || { echo "make coverage failed"; status=1; }; }; } \
	  3>&2 2> $(BUILD)/ci/coverage.time; \
	wait; \
	for t in $(CI_SIDE); do \
	  echo "== make $$t"; \
	  cat $(BUILD)/ci/$$t.log; \
	  [ "$$(cat $(BUILD)/ci/$$t.rc 2> /dev/null)" = 0 ] || { echo "make $$t failed"; status=1; }; \
	done; \
	echo "== make mutants"; \
	{ time { $(MAKE) --no-print-directory mutants 2>&3 || { echo "make mutants failed"; status=1; }; }; } 3>&2 2> $(BUILD)/ci/mutants.time; \
	echo "== seconds per target (lint, elab and formal ran beside test and coverage)"; \
	printf '%-10s %8s %8s\n' target wall cpu; \
	cpu_sum=0; \
	for t in $(CI_TARGETS); do \
	  read -r wall user sys < <(tail -n 1 $(BUILD)/ci/$$t.time 2> /dev/null || true) || true; \
	  if [[ "$${wall:-}" =~ ^[0-9.]+$$ && "$${user:-}" =~ ^[0-9.]+$$ && "$${sys:-}" =~ ^[0-9.]+$$ ]]; then \
	    cpu=$$(awk -v u=$$user -v s=$$sys 'BEGIN {printf "%.0f", u + s}'); \
	    printf '%-10s %8.0f %8s\n' $$t $$wall $$cpu; \
	    cpu_sum=$$((cpu_sum + cpu)); \
	  else \
	    echo "$$t: no time figure in $(BUILD)/ci/$$t.time"; status=1; \
	  fi; \
	  wall=; user=; sys=; \
	done; \
	printf '%-10s %8d %8d\n' ci $$((SECONDS - start)) $$cpu_sum; \
	tail -n 1 $(COV_BUILD)/test/summary.txt 2>/dev/null || true; \
	exit $$status

clean:
	rm -rf $(BUILD)
include syn/synth.mk
