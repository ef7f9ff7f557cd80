# ============================================================================
# coverage.mk : RTL line and branch coverage with Verilator
# ============================================================================

COV_DIR      := $(BUILD)/coverage
COV_WAIVERS  := dv/coverage_waivers.txt
COV_VLT      := $(COV_DIR)/coverage_waivers.vlt
COV_DATA     := $(COV_DIR)/data
COV_LOGS     := $(COV_DIR)/logs
COV_MERGED   := $(COV_DIR)/merged.dat
COV_SUMMARY  := $(COV_DIR)/summary.txt
COV_MISSED   := $(COV_DIR)/uncovered.txt
COV_TARGET   := 90
COV_SIM      := $(VERILATOR_SIM) --coverage-line --coverage-user $(abspath $(COV_VLT))

.PHONY: coverage

# ----------------------------------------------------------------------------
# Waivers
# ----------------------------------------------------------------------------
# A waiver names a file, a piece of text and a reason, separated by two or
# more spaces. Every line of the file that contains the text loses all of its
# coverage points. Matching on text instead of line numbers keeps a waiver on
# its code when the file is edited, and a waiver that matches nothing stops
# the run so that it is reviewed.
define COV_WAIVER_AWK
BEGIN { print "`verilator_config" }

/^[[:space:]]*(#|$$)/ { next }

{
  sub(/^[[:space:]]+/, "")
  if (split($$0, field, /[[:space:]][[:space:]]+/) < 3 || field[3] == "") {
    printf "%s:%d: a waiver needs a file, a text and a reason\n", FILENAME, FNR > "/dev/stderr"
    bad = 1
    next
  }
  matched = 0
  line_number = 0
  while ((status = (getline text < field[1])) > 0) {
    line_number++
    if (index(text, field[2])) {
      printf "coverage_off -file \"%s\" -lines %d\n", field[1], line_number
      matched++
    }
  }
  close(field[1])
  if (status < 0 || matched == 0) {
    printf "%s:%d: \"%s\" is not found in %s\n", FILENAME, FNR, field[2], field[1] > "/dev/stderr"
    bad = 1
  }
}

END { exit bad }
endef
export COV_WAIVER_AWK

$(COV_VLT): $(COV_WAIVERS) FORCE
	@mkdir -p $(@D)
	awk "$$COV_WAIVER_AWK" $< > $@.tmp
	@if cmp -s $@.tmp $@; then rm $@.tmp; else mv $@.tmp $@; fi

# ----------------------------------------------------------------------------
# Coverage builds
# ----------------------------------------------------------------------------
$(COV_DIR)/reduced/tb_reduced: $(COV_VLT) FORCE
	@mkdir -p $(@D)
	$(COV_SIM) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
	  -f $(REDUCED_F) -f $(SVA_F) \
	  -CFLAGS "$(CXX_FLAGS) -DSMB_CFG_REDUCED" $(TB_CPP)

$(COV_DIR)/full/tb_full: $(COV_VLT) FORCE
	@mkdir -p $(@D)
	$(COV_SIM) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
	  -f $(TILE_F) -f $(SVA_F) \
	  -CFLAGS "$(CXX_FLAGS) -DSMB_CFG_FULL" $(TB_CPP)

# The unit bench files are read again here, because the Makefile binds their
# settings to the targets under $(BUILD)/unit only.
define coverage_bench
UNIT_TOP    :=
UNIT_VFLAGS :=
UNIT_CPP    :=
UNIT_CFLAGS :=
include dv/unit/$(1)/build.mk
COV_UNIT_BINS += $(COV_DIR)/unit/$(1)/tb_$(1)
$(COV_DIR)/unit/$(1)/tb_$(1): BENCH_MK     := dv/unit/$(1)/build.mk
$(COV_DIR)/unit/$(1)/tb_$(1): BENCH_TOP    := $$(UNIT_TOP)
$(COV_DIR)/unit/$(1)/tb_$(1): BENCH_VFLAGS := $$(UNIT_VFLAGS)
$(COV_DIR)/unit/$(1)/tb_$(1): BENCH_CPP    := $$(abspath $$(UNIT_CPP))
$(COV_DIR)/unit/$(1)/tb_$(1): BENCH_CFLAGS := $$(UNIT_CFLAGS) -I$(CURDIR)/dv/unit/$(1)
endef

COV_UNIT_BINS :=
$(foreach unit,$(UNITS),$(eval $(call coverage_bench,$(unit))))

$(COV_UNIT_BINS): $(COV_VLT) FORCE
	@test -n "$(BENCH_TOP)" || { echo "$(BENCH_MK) sets no UNIT_TOP" >&2; false; }
	@mkdir -p $(@D)
	$(COV_SIM) --top-module $(BENCH_TOP) --Mdir $(@D) -o $(@F) \
	  $(BENCH_VFLAGS) \
	  -CFLAGS "$(CXX_FLAGS) $(BENCH_CFLAGS)" $(BENCH_CPP)

COV_BINS := $(COV_DIR)/reduced/tb_reduced $(COV_DIR)/full/tb_full $(COV_UNIT_BINS)

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# A point counts as covered when any instance of its module takes it in any
# binary, so a branch that only a unit bench reaches is covered. The hierarchy
# and parameter page are dropped from the key for that reason. Only the
# shipped RTL (rtl/*.v) is counted. Checkers and benches are left out.
define COV_SUMMARY_AWK
/^C / {
  count = $$NF
  key = $$0
  sub(/^C '/, "", key)
  sub(/' [0-9]+$$/, "", key)
  split("", field)
  pairs = split(key, pair, "\001")
  for (i = 2; i <= pairs; i++) {
    split(pair[i], item, "\002")
    field[item[1]] = item[2]
  }
  if (field["f"] !~ /^rtl\/[^\/]+\.v$$/) next
  if (field["t"] != "line" && field["t"] != "branch") next
  point = field["f"] SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["t"] SUBSEP field["o"] SUBSEP field["S"]
  hits[point] += count
}

END {
  for (point in hits) {
    split(point, part, SUBSEP)
    file = part[1]
    type = part[4]
    files[file] = 1
    total[file, type]++
    grand[type]++
    if (hits[point] > 0) {
      covered[file, type]++
      grand_covered[type]++
    } else {
      printf "%s:%d:%d  %-6s  %s\n", file, part[2], part[3], type, part[5] > missed
    }
  }
  if (grand["line"] == 0 || grand["branch"] == 0) {
    print "no line or branch points of the RTL in the merged data" > "/dev/stderr"
    exit 1
  }
  printf "%-28s %18s %18s\n", "file", "lines", "branches"
  for (file in files)
    printf "%-28s %s %s\n", file, cell(covered[file, "line"], total[file, "line"]),
           cell(covered[file, "branch"], total[file, "branch"]) | "sort"
  close("sort")
  printf "%-28s %s %s\n", "total", cell(grand_covered["line"], grand["line"]),
         cell(grand_covered["branch"], grand["branch"])
  line_rate = 100 * grand_covered["line"] / grand["line"]
  branch_rate = 100 * grand_covered["branch"] / grand["branch"]
  printf "target %d%% lines and branches: %s\n", target,
         (line_rate >= target && branch_rate >= target) ? "met" : "missed"
}

function cell(hit, all) {
  return sprintf("%5d/%-5d %5.1f%%", hit, all, all ? 100 * hit / all : 100)
}
endef
export COV_SUMMARY_AWK

# ----------------------------------------------------------------------------
# Run, merge and report
# ----------------------------------------------------------------------------
# Each binary gets its own data folder in SMB_COVERAGE_DIR and must write one
# non-empty .dat file there per simulation context. A binary that leaves the
# folder empty or gives no closing line fails the target, because its share
# of the figures would be missing without notice. Failing tests still count
# towards coverage, and the test target owns their verdict.
coverage: $(COV_BINS)
	@rm -rf $(COV_DATA) $(COV_LOGS) $(COV_DIR)/annotated
	@mkdir -p $(COV_LOGS)
	@for bin in $^; do \
	  name=$${bin##*/}; mkdir -p $(COV_DATA)/$$name; \
	  { SMB_COVERAGE_DIR=$(abspath $(COV_DATA))/$$name \
	      timeout -k 10 $(TEST_TIMEOUT) $$bin $(TEST_ARGS) > $(COV_LOGS)/$$name.log 2>&1 && rc=0 || rc=$$?; \
	    echo "exit $$rc" >> $(COV_LOGS)/$$name.log; } & \
	done; \
	wait
	@broken=0; \
	for bin in $^; do \
	  name=$${bin##*/}; log=$(COV_LOGS)/$$name.log; \
	  closing=$$(grep -E '$(CLOSING)' $$log | tail -n 1 || true); \
	  written=$$(find $(COV_DATA)/$$name -name '*.dat' -size +0 | wc -l); \
	  empty=$$(find $(COV_DATA)/$$name -name '*.dat' -empty | wc -l); \
	  printf '%-24s %-24s %5d data files\n' $$name "$${closing:-no closing line}" $$written; \
	  if [ -z "$$closing" ]; then echo "$$name: no closing line, see $$log" >&2; broken=1; fi; \
	  if [ $$written -eq 0 ]; then echo "$$name: no coverage data in SMB_COVERAGE_DIR" >&2; broken=1; fi; \
	  if [ $$empty -gt 0 ]; then echo "$$name: $$empty empty coverage files" >&2; broken=1; fi; \
	done; \
	[ $$broken -eq 0 ]
	@find $(COV_DATA) -name '*.dat' | sort > $(COV_DIR)/inputs.txt
	verilator_coverage --write $(COV_MERGED) $$(cat $(COV_DIR)/inputs.txt)
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_MERGED)
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-all --annotate-min 1 \
	  $(COV_MERGED) > $(COV_LOGS)/annotate.log
	@awk -v target=$(COV_TARGET) -v missed=$(COV_MISSED).tmp "$$COV_SUMMARY_AWK" \
	  $(COV_MERGED) > $(COV_SUMMARY)
	@touch $(COV_MISSED).tmp; sort -t: -k1,1 -k2,2n $(COV_MISSED).tmp > $(COV_MISSED); rm $(COV_MISSED).tmp
	@echo; cat $(COV_SUMMARY)
	@echo "$$(wc -l < $(COV_MISSED)) uncovered points in $(COV_MISSED)"
	@echo "annotated sources in $(COV_DIR)/annotated"
	@tail -n 1 $(COV_SUMMARY) | grep -q ': met$$'
