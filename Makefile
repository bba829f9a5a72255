# Cochin-PHY build, lint, test and sign-off targets

COC_ROOT := $(abspath .)
export COC_ROOT
BUILD ?= $(COC_ROOT)/build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Builds: subchannels, nibbles, ranks, code width
PARAMS_min := 1 5 1 6
PARAMS_default := 8 10 2 7
PARAMS_max := 8 10 4 8
PARAMS_proof := 2 2 1 4
SHIPPED := min default max

vl_params = $(foreach p,$(join NumSubch= NumNibbles= NumRanks= CodeWidth=,$(PARAMS_$(1))),-G$(p))
sl_params = $(foreach p,$(join NumSubch= NumNibbles= NumRanks= CodeWidth=,$(PARAMS_$(1))),-G $(p))

VL_FLAGS := --binary --timing --assert -O2 -Wno-fatal --x-assign unique --x-initial unique -CFLAGS -O1
VL_SIM_FLAGS := $(VL_FLAGS) --build-jobs $(JOBS)

# The default benches fill a compiler cache that the mutant builds of
# make mutants start from, so their unmutated builds are cache hits. This
# needs one C++ file per generated file and source paths relative to the
# root, because Verilator writes them into the generated code.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime,locale
endif
VL_BENCH := COC_ROOT=. $(VERILATOR)

# The default benches are built once, with line and user coverage, and serve
# the regression, the coverage report and the mutants alike. Coverage changes
# nothing that a test checks, and the assertions stay on. The mutant builds
# must use the same flags, or they miss the cache.
VL_COVERAGE := --coverage-line --coverage-user
VL_OPTIONS_default := --output-groups 0 $(VL_COVERAGE)
export VL_MUTANT_FLAGS := $(VL_FLAGS) $(VL_COVERAGE)

.PHONY: all lint lint-verilator lint-slang test regression benches elab formal synth model mutants mutants-ci
.PHONY: coverage format clean
.PHONY: lint-verilator-% lint-slang-% elab-%

all: lint test elab

# Lint

lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(SHIPPED))

lint-verilator-%:
	@echo "verilator lint: $* build"
	$(VERILATOR) --lint-only -Wall -f rtl/coc.f --top-module coc_top $(call vl_params,$*)

# Fully decoded case statements keep a default so that an unknown state goes
# somewhere known, which slang's extra set reports as redundant.
SLANG_WARN := -Wextra -Wno-case-redundant-default -Werror

lint-slang: $(addprefix lint-slang-,$(SHIPPED))

lint-slang-%:
	@echo "slang lint: $* build"
	$(SLANG) --quiet $(SLANG_WARN) -f rtl/coc.f --top coc_top $(call sl_params,$*)

# Simulation benches, one binary per bench and build

TOP_BENCHES := top_default top_min top_max
UNIT_BENCHES := eye_default eye_cw6 eye_cw8 cmp_default cmp_min sched_default sched_n2 sched_n1 track_default sched_check

$(BUILD)/top_%/Vcoc_tb_top: $(wildcard rtl/*.sv rtl/*.svh dv/tb/*.sv dv/tb/*.svh dv/tb/*.c sw/*.h) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f rtl/coc.f -f dv/tb/tb.f --top-module coc_tb_top \
	  $(call vl_params,$*) -Mdir $(BUILD)/top_$* -o Vcoc_tb_top > $(BUILD)/top_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/top_$*.build.log; exit 1; }

$(BUILD)/eye_%/Vcoc_eye_tb: $(wildcard rtl/*.sv rtl/*.svh dv/unit/*.sv) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f dv/unit/eye_tb.f --top-module coc_eye_tb \
	  $(EYE_PARAMS_$*) -Mdir $(BUILD)/eye_$* -o Vcoc_eye_tb > $(BUILD)/eye_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/eye_$*.build.log; exit 1; }

$(BUILD)/cmp_%/Vcoc_cmp_tb: $(wildcard rtl/*.sv rtl/*.svh dv/unit/*.sv) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f dv/unit/cmp_tb.f --top-module coc_cmp_tb \
	  $(CMP_PARAMS_$*) -Mdir $(BUILD)/cmp_$* -o Vcoc_cmp_tb > $(BUILD)/cmp_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/cmp_$*.build.log; exit 1; }

$(BUILD)/sched_%/Vcoc_sched_tb: $(wildcard rtl/*.sv rtl/*.svh dv/unit/*.sv) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f dv/unit/sched_tb.f --top-module coc_sched_tb \
	  $(SCHED_PARAMS_$*) -Mdir $(BUILD)/sched_$* -o Vcoc_sched_tb > $(BUILD)/sched_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/sched_$*.build.log; exit 1; }

# The setting-rule bench runs with the scheduler benches, under their binary name
$(BUILD)/sched_check/Vcoc_sched_tb: $(wildcard rtl/*.sv rtl/*.svh dv/unit/*.sv) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f dv/unit/regs_check_tb.f --top-module coc_regs_check_tb \
	  -Mdir $(BUILD)/sched_check -o Vcoc_sched_tb > $(BUILD)/sched_check.build.log 2>&1 \
	  || { tail -40 $(BUILD)/sched_check.build.log; exit 1; }

$(BUILD)/track_%/Vcoc_track_tb: $(wildcard rtl/*.sv rtl/*.svh dv/unit/*.sv) Makefile | $(BUILD)
	$(VL_BENCH) $(VL_SIM_FLAGS) $(VL_OPTIONS_$*) -f dv/unit/track_tb.f --top-module coc_track_tb \
	  $(TRACK_PARAMS_$*) -Mdir $(BUILD)/track_$* -o Vcoc_track_tb > $(BUILD)/track_$*.build.log 2>&1 \
	  || { tail -40 $(BUILD)/track_$*.build.log; exit 1; }

EYE_PARAMS_default :=
EYE_PARAMS_cw6 := -GCodeWidth=6 -GNumNibbles=5
EYE_PARAMS_cw8 := -GCodeWidth=8
CMP_PARAMS_default :=
CMP_PARAMS_min := -GNumSubch=1 -GNumNibbles=5
SCHED_PARAMS_default :=
SCHED_PARAMS_n2 := -GNumSubch=2
SCHED_PARAMS_n1 := -GNumSubch=1
TRACK_PARAMS_default :=

BENCH_BINS := $(foreach b,$(TOP_BENCHES),$(BUILD)/$(b)/Vcoc_tb_top) \
  $(foreach b,$(filter eye_%,$(UNIT_BENCHES)),$(BUILD)/$(b)/Vcoc_eye_tb) \
  $(foreach b,$(filter cmp_%,$(UNIT_BENCHES)),$(BUILD)/$(b)/Vcoc_cmp_tb) \
  $(foreach b,$(filter sched_%,$(UNIT_BENCHES)),$(BUILD)/$(b)/Vcoc_sched_tb) \
  $(foreach b,$(filter track_%,$(UNIT_BENCHES)),$(BUILD)/$(b)/Vcoc_track_tb)

$(BUILD):
	mkdir -p $(BUILD)

benches: | $(BUILD)
	$(MAKE) -j$(JOBS) $(BENCH_BINS)

# The regression runs once for make test and make coverage together. It
# fails only when a test could not be run, and make test counts the results.
regression: benches
	dv/run_tests.sh run $(BUILD) dv/tests/regression.list

test: regression
	dv/run_tests.sh count $(BUILD) dv/tests/regression.list dv/tests/known_issues.list

# Elaboration: latches, loops, undriven and multiply driven nets

elab: $(addprefix elab-,$(SHIPPED) proof)

elab-%: | $(BUILD)
	@echo "yosys elaboration: $* build"
	BUILD_PARAMS="$(call sl_params,$*)" $(YOSYS) -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl

# Synthesis of the default build on ASAP7 and OpenSTA timing, outside CI

synth: | $(BUILD)
	syn/run_synth.sh $(BUILD)/synth

# Layout on ASAP7 and the gate-level test, outside CI. Even the minimum
# build is past 40,000 cells, so every unit is laid out as its own top, two
# at a time (PNR_PARALLEL), and the gate-level test runs on the whole
# synthesized build. A unit named top lays out the whole build.

PNR_BUILD ?= min
PNR_UNITS ?= eye seq regs track cmp dly sched dfi rst_sync

.PHONY: pnr
pnr: | $(BUILD)
	syn/run_pnr.sh $(BUILD)/layout $(PNR_BUILD) "$(PARAMS_$(PNR_BUILD))" "$(PNR_UNITS)"

# SymbiYosys proofs of the invariants at the proof build

formal: | $(BUILD)
	dv/formal/run.sh $(BUILD)/formal

# Mutants: every row of the table, or only those marked for CI, and the
# equivalence proofs of the proved rows. They wait for the benches, whose
# builds fill the compiler cache that every mutant build starts from.

mutants: benches
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)
	python3 dv/mutants/equiv.py --build $(BUILD)/equiv --parallel 2

mutants-ci: benches
	python3 dv/mutants/run.py --ci --build $(BUILD)/mutants --jobs $(JOBS)
	python3 dv/mutants/equiv.py --build $(BUILD)/equiv --parallel 2

# Line, branch and plan cover-point coverage of the regression runs named in
# dv/coverage/coverage.list

coverage: regression
	dv/coverage/run.sh $(BUILD)/logs $(BUILD)/coverage

# Verible formatting of the RTL, in place

format:
	verible-verilog-format --flagfile syn/verible.flags --inplace rtl/*.sv

# Murphi models, run outside CI

model: | $(BUILD)
	dv/model/run.sh dv/model/coc_handshake.m $(BUILD)/model
	dv/model/run.sh dv/model/coc_dlypipe.m $(BUILD)/model

clean:
	rm -rf $(BUILD)
