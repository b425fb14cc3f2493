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
UNIT_BENCHES := tl gq fair bmon disc_win map frame stat   # dv/unit/<unit>/ with top kd_<unit>_tb
MUTANT_UNITS := kd_ctx kd_cfg kd_disc kd_rpt kd_reg kd_tl kd_gq kd_alloc kd_fair kd_bmon kd_stat kd_map  # units whose rows of dv/mutants.tsv run in CI

# COMPILER CACHE
# A mutant differs from the plain build in one line, so most of its generated C++ comes from the
# cache. Every mutant folder lies under this one, which is why the base is kept from the first make.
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
# server, so parallel bench builds share NPROC slots. Output groups are off so that every source
# file keeps its own object, which is what lets ccache reuse most of a mutant build.
VFLAGS := --cc --exe --main --timing -Wall -Wno-fatal --assert \
          --x-assign unique --x-initial unique --output-groups 0 \
          -Irtl -Idv/checkers -Idv/tb -y rtl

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
TB_DEPS    := $(wildcard rtl/*.v rtl/*.vh dv/checkers/*.sv dv/tb/*)

# Verilate and compile one bench: folder, top, options and sources. The compile joins the job
# server of a parallel make, or takes NPROC jobs of its own, and a failed build leaves no binary.
define verilate
	@rm -f $(1)/V$(2)
	@mkdir -p $(1)
	@echo "build: $(notdir $(1))"
	@$(VERILATOR) $(VFLAGS) $(3) $(VLT) -Mdir $(1) -o V$(2) --top-module $(2) $(4) > $(1)/build.log 2>&1 || { \
	  grep -E "%Error" $(1)/build.log | head -20; echo "build of $(notdir $(1)) failed, see $(1)/build.log"; exit 1; }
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

define unit_bench
$(BUILD)/test/kd_$(1)_tb/Vkd_$(1)_tb: $(TB_DEPS) $(wildcard dv/unit/$(1)/*)
	@test -f dv/unit/$(1)/kd_$(1)_tb.sv -o -f dv/unit/$(1)/kd_$(1)_tb.f || { \
	  echo "missing dv/unit/$(1)/kd_$(1)_tb.sv"; exit 1; }
	@test -f rtl/kd_$(1).v || { echo "missing rtl/kd_$(1).v"; exit 1; }
	$$(call verilate,$$(@D),kd_$(1)_tb,-Idv/unit/$(1),$(call unit_rtl,$(1)) \
	  $(call checkers,$(call unit_rtl,$(1))) $(call bench_src,dv/unit/$(1),kd_$(1)_tb))
endef
$(foreach u,$(UNIT_BENCHES),$(eval $(call unit_bench,$(u))))

BENCH_BINS := $(BUILD)/test/kd_tb/Vkd_tb $(BUILD)/test/kd_tb_frame/Vkd_tb $(foreach u,$(UNIT_BENCHES),$(BUILD)/test/kd_$(u)_tb/Vkd_$(u)_tb)

benches: $(BENCH_BINS)

# REGRESSION
# Benches that fail to build are left without a binary, and the runner counts their tests as failed.
test:
	@rm -f $(BUILD)/test/summary.txt
	@-$(MAKE) -k -j $(NPROC) --no-print-directory benches
	@scripts/run_tests -j $(NPROC) $(BUILD)/test $(UNIT_BENCHES)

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
# The ccache counts show how much of the mutant builds came from the plain builds.
mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit selected in MUTANT_UNITS, nothing run"; \
	else \
	  [ -z "$(OBJCACHE)" ] || ccache --zero-stats > /dev/null; \
	  status=0; NPROC=$(NPROC) scripts/mutant_run $(BUILD) $(MUTANT_UNITS) || status=1; \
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
	@test -n "$(PROOFS)" || { echo "no proofs in formal/"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@status=0; for p in $(PROOFS); do \
	  n=$$(basename $$p .sby); echo "formal: $$n"; \
	  if (cd $$(dirname $$p) && $(SBY) -f --prefix $(abspath $(BUILD))/formal/$$n $$n.sby) > $(BUILD)/formal/$$n.log 2>&1; then \
	    grep -E "summary: (engine|successful)|DONE" $(BUILD)/formal/$$n.log | sed 's/^SBY [0-9:]* //'; \
	  else \
	    grep -E "summary|DONE|ERROR|rror" $(BUILD)/formal/$$n.log | sed 's/^SBY [0-9:]* //' | head -20; \
	    echo "proof $$n did not pass, log in $(BUILD)/formal/$$n.log"; status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal passed"; else echo "formal failed"; fi; exit $$status

# COVERAGE
# --coverage-line gives line points (blocks, case items) and branch points (if, else and ?: arms).
# The report counts case items as branches too. Cover properties come from --coverage-user.
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD   := $(BUILD)/coverage
COV_FLAGS   := --coverage-line --coverage-user
# The coverage build leaves its one-time setup code unoptimized. That code registers every point,
# makes up half of the generated C++ and took longest to compile at -O1.
COV_VFLAGS  := $(subst -CFLAGS -O1,-MAKEFLAGS OPT_FAST=-O1,$(VFLAGS)) $(COV_FLAGS)
COV_WAIVERS := dv/coverage_waivers.txt
COV_MIN     ?= 90
COV_BENCHES := kd_tb $(foreach u,$(UNIT_BENCHES),kd_$(u)_tb)

# The runner starts every run in this folder, so each is started through scripts/coverage_exec to
# write its own data file. nproc honours OMP_NUM_THREADS, which holds the runner to NPROC jobs.
coverage:
	@start=$$SECONDS; status=0; \
	rm -rf $(COV_BUILD)/run $(COV_BUILD)/data $(COV_BUILD)/report; \
	mkdir -p $(COV_BUILD)/data $(COV_BUILD)/report; \
	$(MAKE) -k --no-print-directory benches BUILD=$(COV_BUILD) VFLAGS="$(COV_VFLAGS)" || status=1; \
	for b in $(COV_BENCHES); do \
	  mkdir -p $(COV_BUILD)/run/$$b; \
	  [ -x $(COV_BUILD)/test/$$b/V$$b ] && ln -s $(CURDIR)/scripts/coverage_exec $(COV_BUILD)/run/$$b/V$$b; \
	done; \
	COVERAGE_BINARIES=$(abspath $(COV_BUILD)/test) COVERAGE_DATA=$(abspath $(COV_BUILD)/data) \
	  OMP_NUM_THREADS=$(NPROC) scripts/run_tests $(COV_BUILD)/run $(UNIT_BENCHES) || status=1; \
	if ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1; then \
	  $(VERILATOR_COVERAGE) --write $(COV_BUILD)/report/coverage.dat $(COV_BUILD)/data/*.dat; \
	  $(VERILATOR_COVERAGE) --write-info $(COV_BUILD)/report/coverage.info $(COV_BUILD)/report/coverage.dat; \
	  $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/report/annotated $(COV_BUILD)/report/coverage.dat > /dev/null; \
	fi; \
	scripts/coverage_report $(COV_BUILD)/report/coverage.dat $(COV_WAIVERS) $(COV_MIN) \
	  $(COV_BUILD)/run/summary.txt $(COV_BUILD)/data | tee $(COV_BUILD)/report/summary.txt || status=1; \
	echo "coverage took $$(( (SECONDS - start) / 60 )) min $$(( (SECONDS - start) % 60 )) s"; \
	if [ $$status -eq 0 ]; then echo "coverage passed"; else echo "coverage failed"; fi; exit $$status

# CI
# Lint, elab and the proofs are single-threaded, so they run beside the test stage and their output is shown
# after it. Every stage runs even after a failure, and the regression summary is repeated last.
ci:
	@mkdir -p $(BUILD)
	@status=0; \
	for t in lint elab formal; do \
	  rm -f $(BUILD)/ci_$$t.rc; \
	  { $(MAKE) --no-print-directory $$t > $(BUILD)/ci_$$t.log 2>&1 && rc=0 || rc=$$?; \
	    echo $$rc > $(BUILD)/ci_$$t.rc; } & \
	done; \
	echo "== make test"; \
	$(MAKE) --no-print-directory test || { echo "make test failed"; status=1; }; \
	wait; \
	for t in lint elab formal; do \
	  echo "== make $$t"; \
	  cat $(BUILD)/ci_$$t.log; \
	  [ "$$(cat $(BUILD)/ci_$$t.rc 2> /dev/null)" = 0 ] || { echo "make $$t failed"; status=1; }; \
	done; \
	echo "== make mutants"; \
	$(MAKE) --no-print-directory mutants || { echo "make mutants failed"; status=1; }; \
	tail -n 1 $(BUILD)/test/summary.txt 2>/dev/null || true; \
	exit $$status

clean:
	rm -rf $(BUILD)
include syn/synth.mk
