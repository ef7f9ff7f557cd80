# ============================================================================
# Makefile : lint, elaboration, simulation, mutant and formal runs
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

BUILD        ?= build
NPROC        := $(shell nproc)
TOP          := smb_top

TILE_F       := rtl/smb_tile.f
REDUCED_F    := rtl/smb_reduced.f
LAYOUT_F     := rtl/smb_layout.f
SVA_F        := rtl/sva/smb_sva.f
INCLUDES     := -Irtl/include
WAIVERS      := syn/verilator_waivers.vlt

TEST_ARGS    ?=
TEST_TIMEOUT ?= 2400

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------
# The cache is kept under the build folder so that an empty HOME works. The
# base directory makes hits independent of where the work tree is checked out.
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE       := $(CCACHE)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

.PHONY: all lint elab test coverage mutants formal clean FORCE
all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only --quiet -Wall $(INCLUDES) --top-module $(TOP) $(WAIVERS)
SLANG_LINT     := slang -q -Wextra -Werror $(INCLUDES) --top $(TOP)

# --lint-only stops before scheduling, where Verilator finds block-level
# combinational loops, so the loop check runs the code generator as the
# coverage build does and writes its output under $(BUILD)/lint.
VERILATOR_LOOPS := verilator --cc --quiet -O2 --assert --coverage-line -Wno-fatal -Werror-UNOPTFLAT \
                   $(INCLUDES) --top-module $(TOP) $(WAIVERS)

lint:
	$(VERILATOR_LINT) -f $(TILE_F)
	$(VERILATOR_LINT) -f $(REDUCED_F)
	$(VERILATOR_LINT) -f $(LAYOUT_F)
	$(VERILATOR_LINT) --assert -f $(TILE_F) -f $(SVA_F)
	$(VERILATOR_LINT) --assert -f $(REDUCED_F) -f $(SVA_F)
	$(VERILATOR_LINT) --assert -f $(LAYOUT_F) -f $(SVA_F)
	$(SLANG_LINT) -f $(TILE_F)
	$(SLANG_LINT) -f $(REDUCED_F)
	$(SLANG_LINT) -f $(LAYOUT_F)
	$(SLANG_LINT) -f $(TILE_F) -f $(SVA_F)
	$(SLANG_LINT) -f $(REDUCED_F) -f $(SVA_F)
	$(SLANG_LINT) -f $(LAYOUT_F) -f $(SVA_F)
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LOOPS) --Mdir $(BUILD)/lint/loops_tile -f $(TILE_F) -f $(SVA_F)
	$(VERILATOR_LOOPS) --Mdir $(BUILD)/lint/loops_reduced -f $(REDUCED_F) -f $(SVA_F)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# Yosys prints only the first error line under -q, so the slang diagnostics
# are taken from the log when the read fails.
define yosys_elab
	yosys -q -l $(BUILD)/elab/$(1).log \
	  -p 'read_slang $(INCLUDES) -f $(2) --top $(TOP); script syn/elab.ys' \
	  || { grep -E ': (error|warning):' $(BUILD)/elab/$(1).log || true; false; }
endef

elab:
	@mkdir -p $(BUILD)/elab
	$(call yosys_elab,tile,$(TILE_F))
	$(call yosys_elab,reduced,$(REDUCED_F))
	$(call yosys_elab,layout,$(LAYOUT_F))

# ----------------------------------------------------------------------------
# Simulation builds
# ----------------------------------------------------------------------------
# Warnings are not fatal here because lint owns them, and a mutant that only
# adds a width warning must still build.
# TRACE=1 adds FST tracing for the --trace option of the binaries.
TRACE_FLAGS   := $(if $(filter 1,$(TRACE)),--trace-fst)
VERILATOR_SIM := verilator --cc --exe --build -j $(NPROC) $(INCLUDES) $(WAIVERS) \
                 --assert --x-assign unique --x-initial unique -O2 -Wno-fatal $(TRACE_FLAGS)
CXX_FLAGS     := -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model
TB_CPP        := $(abspath $(wildcard dv/tb/*.cpp dv/model/*.cpp dv/tests/*.cpp))

# Verilator skips unchanged steps itself, so these always run.
$(BUILD)/reduced/tb_reduced: FORCE
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
	  -f $(REDUCED_F) -f $(SVA_F) \
	  -CFLAGS "$(CXX_FLAGS) -DSMB_CFG_REDUCED" $(TB_CPP)

$(BUILD)/full/tb_full: FORCE
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
	  -f $(TILE_F) -f $(SVA_F) \
	  -CFLAGS "$(CXX_FLAGS) -DSMB_CFG_FULL" $(TB_CPP)

# ----------------------------------------------------------------------------
# Unit benches
# ----------------------------------------------------------------------------
# Every dv/unit/<unit>/build.mk sets UNIT_TOP (top module), UNIT_VFLAGS
# (Verilog sources, file lists and -G overrides, relative to the repository)
# and UNIT_CPP (C++ sources), and may set UNIT_CFLAGS. The bench is built as
# build/unit/<unit>/tb_<unit> with the simulation flags above.
define unit_bench
UNIT_TOP    :=
UNIT_VFLAGS :=
UNIT_CPP    :=
UNIT_CFLAGS :=
include dv/unit/$(1)/build.mk
UNIT_BINS += $(BUILD)/unit/$(1)/tb_$(1)
$(BUILD)/unit/$(1)/tb_$(1): BENCH_MK     := dv/unit/$(1)/build.mk
$(BUILD)/unit/$(1)/tb_$(1): BENCH_TOP    := $$(UNIT_TOP)
$(BUILD)/unit/$(1)/tb_$(1): BENCH_VFLAGS := $$(UNIT_VFLAGS)
$(BUILD)/unit/$(1)/tb_$(1): BENCH_CPP    := $$(abspath $$(UNIT_CPP))
$(BUILD)/unit/$(1)/tb_$(1): BENCH_CFLAGS := $$(UNIT_CFLAGS) -I$(CURDIR)/dv/unit/$(1)
endef

UNITS     := $(patsubst dv/unit/%/build.mk,%,$(wildcard dv/unit/*/build.mk))
UNIT_BINS :=
$(foreach unit,$(UNITS),$(eval $(call unit_bench,$(unit))))

$(UNIT_BINS): FORCE
	@test -n "$(BENCH_TOP)" || { echo "$(BENCH_MK) sets no UNIT_TOP" >&2; false; }
	@mkdir -p $(@D)
	$(VERILATOR_SIM) --top-module $(BENCH_TOP) --Mdir $(@D) -o $(@F) \
	  $(BENCH_VFLAGS) \
	  -CFLAGS "$(CXX_FLAGS) $(BENCH_CFLAGS)" $(BENCH_CPP)

# ----------------------------------------------------------------------------
# RTL coverage
# ----------------------------------------------------------------------------
# COVERAGE=1 makes the test target build the instrumented binaries of
# dv/coverage.mk under $(BUILD)/coverage and run them in place of the plain
# ones. The plain binaries, which make mutants builds, never depend on it.
COVERAGE ?=
COV_ON   := $(filter 1,$(COVERAGE))
include dv/coverage.mk

# ----------------------------------------------------------------------------
# Test run
# ----------------------------------------------------------------------------
# Every binary prints PASS, FAIL or XFAIL lines and closes with
# "N passed, M failed". The binaries of TEST_SPLIT run one process per test,
# so that no single binary holds the end of the run, and the others run
# whole. tb_collar runs all of its tests in one process, where a test alone
# would start from another random state, and tb_scheduler has no --list.
# A process that crashes, times out, runs nothing or prints no closing line
# counts as one more failure, and so does a binary that lists no test.
# The tests of the largest binaries start first, because they take longest.
#
# test-run leaves the logs and test-summary reads them, so that CI can print
# the summary after every other target. With COVERAGE=1 the coverage summary
# comes before the test summary, so that the test summary still closes the
# log, and a missed coverage target also fails.
ifeq ($(COV_ON),1)
TEST_BINS := $(COV_BINS)
TEST_LOGS := $(COV_LOGS)
else
TEST_BINS := $(BUILD)/reduced/tb_reduced $(BUILD)/full/tb_full $(UNIT_BINS)
TEST_LOGS := $(BUILD)/logs
endif
TEST_JOBS  ?= $(NPROC)
TEST_SPLIT ?= tb_reduced tb_full tb_controller tb_ra
TEST_WHOLE := all-tests
CLOSING    := ^[0-9]+ passed, [0-9]+ failed$$

.PHONY: test-run test-summary

# One job of the run: the binary and a test name or $(TEST_WHOLE)
define TEST_JOB
bin=$$1
part=$$2
name=$${bin##*/}
log=$(TEST_LOGS)/$$name/$$part.log
select=
[ "$$part" = $(TEST_WHOLE) ] || select="--test $$part"
$(if $(COV_ON),$(COV_ENV))
start=$$(date +%s)
timeout -k 10 $(TEST_TIMEOUT) $$bin $(TEST_ARGS) $$select > $$log 2>&1 && rc=0 || rc=$$?
echo "exit $$rc" >> $$log
echo "$$name $$part $$(( $$(date +%s) - start ))" >> $(TEST_LOGS)/seconds.txt
endef
export TEST_JOB

test-run: $(TEST_BINS)
	@rm -rf $(TEST_LOGS) && mkdir -p $(TEST_LOGS)
	$(if $(COV_ON),@$(COV_PREPARE))
	@for bin in $^; do \
	  name=$${bin##*/}; tests=$(TEST_LOGS)/$$name/tests.txt; mkdir -p $(TEST_LOGS)/$$name; \
	  if [ -z "$(strip $(TEST_ARGS))" ] && [[ " $(TEST_SPLIT) " == *" $$name "* ]]; then \
	    $$bin --list > $$tests || { echo "$$bin --list failed" >&2; : > $$tests; }; \
	  else \
	    echo $(TEST_WHOLE) > $$tests; \
	  fi; \
	done
	@for bin in $$(ls -S $^); do sed "s|^|$$bin |" $(TEST_LOGS)/$${bin##*/}/tests.txt; done > $(TEST_LOGS)/jobs.txt
	@xargs -P $(TEST_JOBS) -L 1 bash -c "$$TEST_JOB" job < $(TEST_LOGS)/jobs.txt

define TEST_SUMMARY
total_passed=0; total_failed=0; summary=""; \
for bin in $(TEST_BINS); do \
  name=$${bin##*/}; passed=0; failed=0; xfail=0; status=ok; \
  parts=$$(cat $(TEST_LOGS)/$$name/tests.txt 2>/dev/null || true); \
  if [ -z "$$parts" ]; then status="no test list"; failed=1; fi; \
  for part in $$parts; do \
    log=$(TEST_LOGS)/$$name/$$part.log; where=$${part#$(TEST_WHOLE)}; \
    if [ ! -f $$log ]; then \
      [ "$$status" != ok ] || status="$${where:+$$where: }not run"; failed=$$((failed + 1)); continue; \
    fi; \
    grep -Ev '$(CLOSING)|^exit [0-9]+$$' $$log || true; \
    rc=$$(tail -n 1 $$log | sed -n 's/^exit \([0-9]*\)$$/\1/p'); \
    closing=$$(grep -E '$(CLOSING)' $$log | tail -n 1 || true); \
    part_passed=$$(echo "$$closing" | awk '{print $$1 + 0}'); \
    part_failed=$$(echo "$$closing" | awk '{print $$3 + 0}'); \
    part_xfail=$$(grep -c '^XFAIL ' $$log || true); \
    part_status=ok; \
    if [ -z "$$rc" ]; then part_status="no exit status"; \
    elif [ -z "$$closing" ]; then part_status="no closing line, exit $$rc"; \
    elif [ $$((part_passed + part_failed + part_xfail)) -eq 0 ]; then part_status="ran no test"; \
    elif [ $$part_failed -gt 0 ]; then part_status=failed; \
    elif [ $$rc -ne 0 ]; then part_status="exit $$rc"; fi; \
    if [ "$$part_status" != ok ] && [ "$$part_status" != failed ]; then \
      part_failed=$$((part_failed + 1)); part_status="$${where:+$$where: }$$part_status"; \
    fi; \
    [ "$$status" != ok ] || status=$$part_status; \
    passed=$$((passed + part_passed)); failed=$$((failed + part_failed)); xfail=$$((xfail + part_xfail)); \
  done; \
  total_passed=$$((total_passed + passed)); total_failed=$$((total_failed + failed)); \
  summary+=$$(printf '%-24s %7d %7d %7d   %s' $$name $$passed $$failed $$xfail "$$status")$$'\n'; \
done; \
{ echo; \
  printf '%-24s %7s %7s %7s   %s\n' binary passed failed xfail status; \
  printf '%s' "$$summary"; \
  echo "$$total_passed passed, $$total_failed failed"; } > $(TEST_LOGS)/summary.txt
endef

define TEST_REPORT
@mkdir -p $(TEST_LOGS)
@$(TEST_SUMMARY)
$(if $(COV_ON),@$(COV_REPORT))
@cat $(TEST_LOGS)/summary.txt; \
tail -n 1 $(TEST_LOGS)/summary.txt | grep -q ' 0 failed$$' \
$(if $(COV_ON),&& [ ! -s $(COV_VERDICT) ])
endef

test: test-run
	$(TEST_REPORT)

test-summary:
	$(TEST_REPORT)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
MUTANT_JOBS ?= $(shell echo $$(( $(NPROC) > 1 ? $(NPROC) / 2 : 1 )))

mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
# Every dv/formal/*.sby runs with all of its tasks, each in its own folder
# under $(BUILD)/formal. A task that does not pass fails the target.
formal:
	bash dv/formal/run_proofs.sh $(BUILD)/formal

# ----------------------------------------------------------------------------
# CI
# ----------------------------------------------------------------------------
# .ci/run makes ci-checks with -j and -k, then test-summary, so that every
# check runs even after a failure and the test summary closes the log. The
# longest targets come first, because make starts the prerequisites in this
# order. The full tile's instrumented build is named ahead of the test run,
# so that it starts before the other builds when job slots are short.
CI_GATESIM := ci-gatesim-rtl ci-gatesim-layout-rtl
CI_FIRST   := $(if $(COV_ON),$(COV_DIR)/full/tb_full)

.PHONY: ci-checks $(CI_GATESIM)
ci-checks: $(CI_FIRST) test-run mutants formal $(CI_GATESIM) lint elab

ci-gatesim-rtl:
	$(MAKE) --no-print-directory gatesim GATE_SOURCE=rtl

ci-gatesim-layout-rtl:
	$(MAKE) --no-print-directory gatesim GATE_CONFIG=layout GATE_SOURCE=rtl

# ----------------------------------------------------------------------------
# Synthesis and unplaced timing (outside CI)
# ----------------------------------------------------------------------------
include syn/synth.mk
include syn/gatesim.mk
include syn/pnr.mk

clean:
	rm -rf $(BUILD)
