# Duchesne-CT build, lint, elaboration and tests
#
# Every tool runs from the repository root, and the .f file lists hold paths
# relative to it. Everything generated goes under build/.

SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:

TOP := dct_top
BUILDS := full lite notau
JOBS ?= $(shell nproc)
PYTHON ?= python3

export TMPDIR ?= /tmp

# Compiler cache for the generated C++. Verilator's makefiles put $(OBJCACHE)
# in front of every compile, and a mutant copy or a rebuild after a small RTL
# change leaves most files as they were. The cache lives under build/, paths
# are hashed relative to the tree so that the copies under build/mutants/ hit
# the product's entries, and the precompiled headers that Verilator includes
# with -include need the two sloppiness settings.
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
export CCACHE_MAXSIZE ?= 4G

# BUILD=full, BUILD=lite or BUILD=notau on the command line selects one build
ifeq ($(origin BUILD),command line)
  SELECTED_BUILDS := $(BUILD)
else
  SELECTED_BUILDS := $(BUILDS)
endif
ifneq ($(filter-out $(BUILDS),$(SELECTED_BUILDS)),)
  $(error BUILD must be one of: $(BUILDS))
endif

# Builds. The lite build keeps the tau finder, and notau is the full build without it.
PARAMS_full := EGM_EN=1 SPY_EN=1 TAU_EN=1
PARAMS_lite := EGM_EN=0 SPY_EN=0 TAU_EN=1
PARAMS_notau := EGM_EN=1 SPY_EN=1 TAU_EN=0
FILELIST_full := rtl/dct_full.f
FILELIST_lite := rtl/dct_lite.f
FILELIST_notau := rtl/dct_full.f
CHECKLIST_full := rtl/dct_check.f
CHECKLIST_lite := rtl/dct_check_lite.f
CHECKLIST_notau := rtl/dct_check.f

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint elab test test-bins clean FORCE
all: lint elab test

# Lint. The builds lint side by side, the Verilator runs first because they
# take longest, and statement reordering is off because Verilator runs its
# whole pipeline even for --lint-only and that optimization took half of the
# run without reporting anything.
lint:
	@$(MAKE) --no-print-directory -j2 $(addprefix lint-verilator-,$(SELECTED_BUILDS)) \
	  $(addprefix lint-,$(SELECTED_BUILDS))

lint-%: lint-verilator-% lint-slang-%
	@echo "lint $*: passed"

lint-verilator-%: FORCE
	@mkdir -p build/lint-$*
	$(VERILATOR) --lint-only -Wall --assert -fno-reorder --top-module $(TOP) \
	  $(addprefix -G,$(PARAMS_$*)) \
	  rtl/lint/verilator.vlt -f $(FILELIST_$*) -f $(CHECKLIST_$*) \
	  2>&1 | tee build/lint-$*/verilator.log

lint-slang-%: FORCE
	@mkdir -p build/lint-$*
	$(SLANG) -q --top $(TOP) $(addprefix -G ,$(PARAMS_$*)) \
	  -f rtl/lint/slang.f -f $(FILELIST_$*) -f $(CHECKLIST_$*) \
	  2>&1 | tee build/lint-$*/slang.log

# Elaboration. Each build runs in one Yosys process of about 1.4 GB, so two
# run side by side.
elab:
	@$(MAKE) --no-print-directory -j$(if $(filter 1,$(JOBS)),1,2) $(addprefix elab-,$(SELECTED_BUILDS))

elab-%: FORCE
	@mkdir -p build/elab-$*
	DCT_FILELIST=$(FILELIST_$*) DCT_OUT_DIR=build/elab-$* DCT_TOP=$(TOP) \
	DCT_PARAMS="$(PARAMS_$*)" \
	  $(YOSYS) -q -l build/elab-$*/yosys.log -c syn/elab.tcl \
	  || { grep -E "error|ERROR" build/elab-$*/yosys.log; exit 1; }

# Unit tests
# A unit test lives in dv/unit/NAME/ with a Verilator file list tb.f, which
# names the top module, the RTL, the testbench and its C++ main. It builds into
# build/test-unit/NAME/Vtb and runs from the manifest dv/tests.list.
UNITS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
UNIT_BINS := $(foreach unit,$(UNITS),build/test-unit/$(unit)/Vtb)

# The generated C++ compiles at -O1 rather than Verilator's default -Os. The
# codec testbench then built in 20% less CPU time and ran in 45% less.
# Verilator would otherwise concatenate its output into as many files as there
# are build jobs. With --output-groups 0 every build writes the same files
# whatever JOBS is, so a mutant copy, which builds with one job, finds the
# unchanged files in the compiler cache.
VERILATOR_SIM_FLAGS := --cc --exe --build --build-jobs $(JOBS) --output-groups 0 --assert -fno-reorder \
  --x-assign unique --x-initial unique -CFLAGS -I$(CURDIR)/dv/common \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

test-bins: $(UNIT_BINS)

# Verilator skips unchanged inputs itself, so the rule always runs. The old
# binary is removed first so that a failed build can never leave a stale one.
build/test-unit/%/Vtb: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build unit $*"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(UNIT_FLAGS_$*) -Mdir $(@D) --prefix Vtb -o Vtb \
	  -f dv/unit/$*/tb.f > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# The runner builds every binary that the manifest names, one make call each,
# and starts the tests of a binary as soon as it is built, so tests fill the
# cores while the single-threaded Verilator runs of other builds go on. A
# binary that failed to build makes its tests fail, so the summary still covers
# the whole manifest. Every top-level test writes its coverage data for make
# coverage, and the old data goes first so that a report never mixes two runs.
# The build command goes through a variable so that make -n does not take the
# runner for a recursive make and run it.
TEST_BUILD = $(MAKE) --no-print-directory -s JOBS=$(JOBS)

test:
	@rm -rf $(COVERAGE_DIR)/data
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) --log-dir build/test \
	  --build "$(TEST_BUILD)" --coverage-dir $(COVERAGE_DIR)/data dv/tests.list

# Formal proofs
.PHONY: formal
formal: formal-codec formal-swap formal-align

# Protocol model, outside CI. Each run is a settings file in dv/model/runs put in
# front of the shared model, checked on its own. MODEL_RUNS picks a subset.
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 1
MODEL_RUNS ?= $(sort $(basename $(notdir $(wildcard dv/model/runs/*.m))))

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }
	@mkdir -p build/model
	@for run in $(MODEL_RUNS); do \
	  cat dv/model/runs/$$run.m dv/model/table_access.m > build/model/$$run.m || exit 1; \
	  $(RUMUR) --pack-state off --threads $(MODEL_THREADS) --output build/model/$$run.c build/model/$$run.m || exit 1; \
	  $(MODEL_CC) -std=c11 -O2 -mcx16 -o build/model/$$run build/model/$$run.c -lpthread || exit 1; \
	  build/model/$$run > build/model/$$run.log 2>&1 \
	    || { sed -n '/error trace/,$$p' build/model/$$run.log; echo "model $$run: FAIL"; exit 1; }; \
	  grep -q "No error found" build/model/$$run.log || { echo "model $$run: no verdict"; exit 1; }; \
	  echo "model $$run: $$(grep -E 'states, .* rules fired' build/model/$$run.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	done

clean:
	rm -rf build

FORCE:

# Targets of the units and flows, kept beside their sources
include $(sort $(wildcard dv/*/*/Makefile.inc dv/*/Makefile.inc syn/*/Makefile.inc))
