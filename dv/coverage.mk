# ============================================================================
# coverage.mk : RTL block, branch and cover point coverage with Verilator
# ============================================================================

COV_DIR      := $(BUILD)/coverage
COV_WAIVERS  := dv/coverage_waivers.txt
COV_VLT      := $(COV_DIR)/coverage_waivers.vlt
COV_DATA     := $(COV_DIR)/data
COV_LOGS     := $(COV_DIR)/logs
COV_MERGED   := $(COV_DIR)/merged.dat
COV_SUMMARY  := $(COV_DIR)/summary.txt
COV_MISSED   := $(COV_DIR)/uncovered.txt
COV_VERDICT  := $(COV_DIR)/verdict.txt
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
# The top-level models are compiled one generated file at a time, with no
# function over 1,000 statements. Verilator otherwise joins the files into one
# unit per build job, and GCC at -Os spent about 800 CPU seconds on the full
# tile's unit that holds the long top-level sequential functions, ten times as
# long as on any other unit.
COV_SPLIT_FLAGS := --output-groups 0 --output-split-cfuncs 1000

$(COV_DIR)/reduced/tb_reduced: $(COV_VLT) FORCE
	@mkdir -p $(@D)
	$(COV_SIM) $(COV_SPLIT_FLAGS) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
	  -f $(REDUCED_F) -f $(SVA_F) \
	  -CFLAGS "$(CXX_FLAGS) -DSMB_CFG_REDUCED" $(TB_CPP)

$(COV_DIR)/full/tb_full: $(COV_VLT) FORCE
	@mkdir -p $(@D)
	$(COV_SIM) $(COV_SPLIT_FLAGS) --top-module $(TOP) --Mdir $(@D) -o $(@F) \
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
# and parameter page are dropped from the key for that reason. Block and
# branch figures count only the shipped RTL (rtl/*.v). Cover points are the
# cover property statements of the checkers (rtl/sva/*.sv), summed over every
# instance and binary, and each one must be hit at least once.
#
# Verilator's line points are statement blocks, not source lines, so they are
# reported as blocks. A block is the body of an always block, for loop or
# function, a case item or an arm of an if and else-if chain. Branch points
# come in pairs, on the taken and not-taken arms of the other if statements
# and on the two arms of every conditional operator.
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
  if (field["t"] == "user" && field["f"] ~ /^rtl\/sva\/[^\/]+\.sv$$/) {
    cover[field["f"] SUBSEP field["l"] SUBSEP field["o"]] += count
    next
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
    kinds[type, part[5]]++
    if (hits[point] > 0) {
      covered[file, type]++
      grand_covered[type]++
      kinds_covered[type, part[5]]++
    } else {
      printf "%s:%d:%d  %-6s  %s\n", file, part[2], part[3], type == "line" ? "block" : type, part[5] > missed
    }
  }
  if (grand["line"] == 0 || grand["branch"] == 0) {
    print "no block or branch points of the RTL in the merged data" > "/dev/stderr"
    exit 1
  }

  printf "%-28s %18s %18s\n", "file", "blocks", "branches"
  for (file in files)
    printf "%-28s %s %s\n", file, cell(covered[file, "line"], total[file, "line"]),
           cell(covered[file, "branch"], total[file, "branch"]) | "sort"
  close("sort")
  printf "%-28s %s %s\n", "total", cell(grand_covered["line"], grand["line"]),
         cell(grand_covered["branch"], grand["branch"])

  print ""
  printf "%-28s %-18s %s\n", "counted as", "Verilator point", "covered"
  for (kind in kinds) {
    split(kind, part, SUBSEP)
    printf "%-28s %-18s %s\n", part[1] == "line" ? "block" : "branch", part[1] " " part[2],
           cell(kinds_covered[kind], kinds[kind]) | "sort"
  }
  close("sort")

  print ""
  printf "%-36s %-28s %12s\n", "cover point", "checker", "hits"
  points = 0
  unhit = 0
  for (point in cover) {
    split(point, part, SUBSEP)
    checker = part[1]
    sub(/^.*\//, "", checker)
    printf "%-36s %-28s %12d\n", part[3], checker ":" part[2], cover[point] | "sort"
    points++
    if (cover[point] == 0) unhit++
  }
  close("sort")
  printf "%d of %d cover points hit\n", points - unhit, points

  line_rate = 100 * grand_covered["line"] / grand["line"]
  branch_rate = 100 * grand_covered["branch"] / grand["branch"]
  met = line_rate >= target && branch_rate >= target
  printf "target %d%% blocks and branches: %s\n", target, met ? "met" : "missed"
  if (points == 0) print "no cover points in the merged data" >> verdict
  if (unhit > 0) printf "%d cover points never hit\n", unhit >> verdict
  if (!met) printf "block and branch target of %d%% missed\n", target >> verdict
}

function cell(hit, all) {
  return sprintf("%5d/%-5d %5.1f%%", hit, all, all ? 100 * hit / all : 100)
}
endef
export COV_SUMMARY_AWK

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# The test targets call these steps when COVERAGE=1. COV_PREPARE empties the
# data folders, COV_ENV gives every process of the run its own folder in
# SMB_COVERAGE_DIR, and COV_REPORT merges the data and prints the summary.
# COV_REPORT does not stop the recipe, because the test summary must still
# close the log. It writes every reason for failing to $(COV_VERDICT)
# instead, and the test target fails while that file is not empty.
#
# Every binary must write at least one non-empty .dat file per simulation
# context. A binary that leaves its folder empty fails the run, because its
# share of the figures would be missing without notice.
COV_PREPARE = rm -rf $(COV_DATA) $(COV_DIR)/annotated $(COV_VERDICT) && \
              mkdir -p $(COV_DATA) && touch $(COV_VERDICT)

COV_ENV = mkdir -p $(COV_DATA)/$$name/$$part && \
          export SMB_COVERAGE_DIR=$(abspath $(COV_DATA))/$$name/$$part

define COV_REPORT
mkdir -p $(COV_LOGS); \
for bin in $(TEST_BINS); do \
  name=$${bin##*/}; \
  mkdir -p $(COV_DATA)/$$name; \
  written=$$(find $(COV_DATA)/$$name -name '*.dat' -size +0 | wc -l); \
  empty=$$(find $(COV_DATA)/$$name -name '*.dat' -empty | wc -l); \
  if [ $$written -eq 0 ]; then echo "$$name wrote no coverage data" >> $(COV_VERDICT); fi; \
  if [ $$empty -gt 0 ]; then echo "$$name wrote $$empty empty coverage files" >> $(COV_VERDICT); fi; \
done; \
find $(COV_DATA) -name '*.dat' -size +0 | sort > $(COV_DIR)/inputs.txt; \
echo; \
if [ ! -s $(COV_DIR)/inputs.txt ]; then \
  echo "no coverage data to merge" >> $(COV_VERDICT); \
elif ! { verilator_coverage --write $(COV_MERGED) $$(cat $(COV_DIR)/inputs.txt) && \
         verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_MERGED) && \
         verilator_coverage --annotate $(COV_DIR)/annotated --annotate-all --annotate-min 1 \
           $(COV_MERGED); } > $(COV_LOGS)/merge.log 2>&1; then \
  cat $(COV_LOGS)/merge.log; \
  echo "verilator_coverage failed, see $(COV_LOGS)/merge.log" >> $(COV_VERDICT); \
elif ! awk -v target=$(COV_TARGET) -v missed=$(COV_MISSED).tmp -v verdict=$(COV_VERDICT) \
         "$$COV_SUMMARY_AWK" $(COV_MERGED) > $(COV_SUMMARY); then \
  echo "the coverage summary failed" >> $(COV_VERDICT); \
else \
  touch $(COV_MISSED).tmp; sort -t: -k1,1 -k2,2n $(COV_MISSED).tmp > $(COV_MISSED); rm $(COV_MISSED).tmp; \
  cat $(COV_SUMMARY); \
  echo "$$(wc -l < $(COV_MISSED)) uncovered points in $(COV_MISSED)"; \
  echo "annotated sources in $(COV_DIR)/annotated"; \
fi; \
sed 's/^/coverage: /' $(COV_VERDICT)
endef

# The name of the instrumented test run before it became part of make test
coverage:
	$(MAKE) test COVERAGE=1
