# =============================================================================
# coverage.mk : line and branch coverage of the RTL
# =============================================================================
# Included from the top Makefile. Every unit test of TESTS and every top-level
# test of TB_TESTS, less TB_KNOWN_FAIL, is built with coverage and run on its
# own seed and arguments. Figures count the files under rtl/ only.

.SECONDEXPANSION:

COV_DIR       := $(BUILD)/coverage
COV_WAIVERS   := dv/coverage_waivers.txt
COV_THRESHOLD := 90
COV_FLAGS     := --coverage-line --coverage-user
COV_MERGED    := $(COV_DIR)/merged.dat
COV_SUMMARY   := $(COV_DIR)/summary.txt
COV_UNCOVERED := $(COV_DIR)/uncovered.txt
COV_CONFIG    := $(COV_DIR)/coverage.vlt
VERILATOR_COV ?= verilator_coverage

COV_TB_OBJ    := $(COV_DIR)/top/obj
COV_TB_BINARY := $(COV_TB_OBJ)/Vtb_top

# test lists are read when the recipes run, so the include order is free
COV_UNIT_TESTS = $(TESTS)
COV_TB_TESTS   = $(filter-out $(TB_KNOWN_FAIL),$(TB_TESTS))
COV_TB_FLAGS   = $(subst --Mdir $(TB_OBJ),--Mdir $(COV_TB_OBJ),$(TB_FLAGS)) $(COV_FLAGS) $(COV_CONFIG)

# A unit test runs the binary named by the Makefile's test_build, its own
# unless NAME_BUILD names another (heavy for heavy_saturate).
cov_build = $(call test_build,$(1))

cov_need = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is required but was not found" >&2; exit 127; }

# A data file without a single point from rtl/ means the run recorded nothing.
cov_check_data = test -s $(1) && grep -q $$'\x01f\x02rtl/' $(1) \
  || { echo "error: $(1) holds no coverage of the RTL" >&2; exit 1; }

.PHONY: coverage
.PRECIOUS: $(COV_DIR)/%/Vtest

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Files under dv/ get no line points, because a point inside a checker
# function called under $past is a side effect that Verilator refuses. Cover
# properties stay.
$(COV_CONFIG): dv/coverage.mk
	@mkdir -p $(COV_DIR)
	printf '`verilator_config\ncoverage_off -file "dv/*"\n' > $@

$(COV_DIR)/%/Vtest: $$($$*_SOURCES) $$($$*_DEPS) $$(HEADERS) $(COV_CONFIG) Makefile
	@$(call cov_need,$(VERILATOR))
	@test -n "$($*_TOP)" || { echo "error: test $* has no $*_TOP" >&2; exit 1; }
	@rm -rf $(COV_DIR)/$*/obj
	@mkdir -p $(COV_DIR)/$*
	$(VERILATOR) $(VERILATOR_SIM) $(COV_FLAGS) $(COV_CONFIG) $($*_VFLAGS) --top-module $($*_TOP) \
	  -Mdir $(COV_DIR)/$*/obj -o ../Vtest $($*_SOURCES) > $(COV_DIR)/$*/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/$*/build.log >&2; exit 1; }

# The top-level build takes the options of the normal one with its own folder.
$(COV_TB_BINARY): $$(TB_DEPS) $(COV_CONFIG) Makefile
	@$(call cov_need,$(VERILATOR))
	@case ' $(COV_TB_FLAGS) ' in *' --Mdir $(COV_TB_OBJ) '*) ;; \
	  *) echo "error: cannot move the top-level build to $(COV_TB_OBJ)" >&2; exit 1 ;; esac
	@mkdir -p $(COV_TB_OBJ)
	$(VERILATOR) $(COV_TB_FLAGS) $(TB_WAIVERS) $(TB_DUT_SOURCES) $(TB_SV) $(TB_C) -o Vtb_top \
	  > $(COV_DIR)/top/build.log 2>&1 || { tail -40 $(COV_DIR)/top/build.log >&2; exit 1; }

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A run records its result in a status file and lets the other tests go on.
# The merge step fails on any result other than pass.
define cov_result
if test $$status -ne 0; then result="exit $$status"; \
elif ! grep -q $(2) $(1); then result="no PASS line"; \
elif ! grep -q $$'\x01f\x02rtl/' $(3) 2>/dev/null; then result="no coverage data"; \
else result=pass; fi; \
echo "$$result" > $(4); \
test "$$result" = pass || echo "error: test $(5) under coverage: $$result" >&2
endef

coverage-unit-%: $(COV_DIR)/$$(call cov_build,$$*)/Vtest
	@mkdir -p $(COV_DIR)/$*
	@rm -f $(COV_DIR)/$*/coverage.dat $(COV_DIR)/$*/status
	status=0; \
	  timeout $(TEST_TIMEOUT) $< $(SIM_RUN_ARGS) $($*_ARGS) \
	    +verilator+coverage+file+$(COV_DIR)/$*/coverage.dat \
	    > $(COV_DIR)/$*/run.log 2>&1 || status=$$?; \
	  tail -n 3 $(COV_DIR)/$*/run.log; \
	  $(call cov_result,$(COV_DIR)/$*/run.log,-x 'PASS',$(COV_DIR)/$*/coverage.dat,$(COV_DIR)/$*/status,$*)

coverage-top-%: $(COV_TB_BINARY)
	@test -n "$(TB_SEED_$*)" || { echo "error: no seed for test $*" >&2; exit 1; }
	@rm -f $(COV_DIR)/top/$*.dat $(COV_DIR)/top/$*.status
	status=0; \
	  timeout $(TEST_TIMEOUT) $(COV_TB_BINARY) +TEST=$* +SEED=$(TB_SEED_$*) \
	    +MAX_CYCLES=$(TB_CYCLES_$*) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_$*) \
	    +verilator+coverage+file+$(COV_DIR)/top/$*.dat \
	    > $(COV_DIR)/top/$*.log 2>&1 || status=$$?; \
	  grep -E "^(PASS|ERROR)|Fatal|records," $(COV_DIR)/top/$*.log | tail -n 5; \
	  $(call cov_result,$(COV_DIR)/top/$*.log,"^PASS $*$$",$(COV_DIR)/top/$*.dat,$(COV_DIR)/top/$*.status,top-level $*)

# -----------------------------------------------------------------------------
# Merge and summary
# -----------------------------------------------------------------------------
# cov_collect adds a test's data when it passed, and its name to the failures
# otherwise
cov_collect = result=$$(cat $(2) 2>/dev/null || echo "not run"); \
  if test "$$result" = pass; then data="$$data $(3)"; \
  else failed="$$failed$${failed:+, }$(1) ($$result)"; fi

coverage: $$(addprefix coverage-unit-,$$(COV_UNIT_TESTS)) $$(addprefix coverage-top-,$$(COV_TB_TESTS))
	@$(call cov_need,$(VERILATOR_COV))
	@data=""; failed=""; \
	  for test in $(COV_UNIT_TESTS); do \
	    $(call cov_collect,$$test,$(COV_DIR)/$$test/status,$(COV_DIR)/$$test/coverage.dat); \
	  done; \
	  for test in $(COV_TB_TESTS); do \
	    $(call cov_collect,top-level $$test,$(COV_DIR)/top/$$test.status,$(COV_DIR)/top/$$test.dat); \
	  done; \
	  test -n "$$data" || { echo "error: no test left coverage data" >&2; exit 1; }; \
	  echo "$(VERILATOR_COV) --write $(COV_MERGED) $$data"; \
	  $(VERILATOR_COV) --write $(COV_MERGED) $$data; \
	  $(call cov_check_data,$(COV_MERGED)); \
	  rm -rf $(COV_DIR)/annotated; \
	  $(VERILATOR_COV) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  status=0; \
	  awk -v waivers="$(wildcard $(COV_WAIVERS))" -v summary=$(COV_SUMMARY) \
	    -v uncovered=$(COV_UNCOVERED) -v threshold=$(COV_THRESHOLD) \
	    -v units="$(strip $(COV_UNIT_TESTS))" -v tops="$(strip $(COV_TB_TESTS))" \
	    -v skipped="$(strip $(filter $(TB_KNOWN_FAIL),$(TB_TESTS)))" -v failures="$$failed" \
	    "$$COV_SUMMARY_AWK" $(COV_MERGED) || status=$$?; \
	  cat $(COV_SUMMARY); \
	  exit $$status

# -----------------------------------------------------------------------------
# Summary program
# -----------------------------------------------------------------------------
# Points of type line (blocks and case items) and branch (if and ?: arms) are
# keyed by file, line, column and kind without the instance, so a point is
# covered when any instance of its module hit it. Cover properties of the
# checkers are keyed by label and file and summed over instances. A waiver is a line of the waiver file
# that reads "rtl/<file>:<line> <reason>" and removes every point of that line.
define COV_SUMMARY_AWK
function pct(hit, total) {
  return total ? 100.0 * hit / total : 100.0
}

function source_line(file, line,    text, n) {
  if (!(file in loaded)) {
    loaded[file] = 1
    n = 0
    while ((getline text < file) > 0) source[file, ++n] = text
    close(file)
  }
  text = source[file, line]
  gsub(/^[ \t]+/, "", text)
  return substr(text, 1, 72)
}

BEGIN {
  soh = sprintf("%c", 1)
  stx = sprintf("%c", 2)
  failed = 0
  if (waivers != "") {
    while ((getline entry < waivers) > 0) {
      entry_number++
      sub(/^[ \t]+/, "", entry)
      if (entry == "" || substr(entry, 1, 1) == "#") continue
      place = entry
      sub(/[ \t].*$$/, "", place)
      why = entry
      sub(/^[^ \t]+[ \t]*/, "", why)
      if (place !~ /^rtl\/.+:[0-9]+$$/ || why == "") {
        printf "error: %s line %d needs rtl/<file>:<line> and a reason\n", waivers, entry_number > "/dev/stderr"
        failed = 1
        continue
      }
      reason[place] = why
    }
    close(waivers)
  }
}

substr($$0, 1, 3) == "C '" {
  last = length($$0)
  while (last > 3 && substr($$0, last, 1) != "'") last--
  count = substr($$0, last + 2) + 0
  fields = split(substr($$0, 4, last - 4), part, soh)
  file = ""; line = ""; column = ""; kind = ""; label = ""; instance = ""
  for (i = 1; i <= fields; i++) {
    if (split(part[i], pair, stx) != 2) continue
    if (pair[1] == "f") file = pair[2]
    else if (pair[1] == "l") line = pair[2]
    else if (pair[1] == "n") column = pair[2]
    else if (pair[1] == "t") kind = pair[2]
    else if (pair[1] == "o") label = pair[2]
    else if (pair[1] == "h") instance = pair[2]
  }
  if (file ~ /^rtl\// && (kind == "line" || kind == "branch")) {
    point = file SUBSEP line SUBSEP column SUBSEP kind SUBSEP label
    points[point] += count
  } else if (kind == "user" && file ~ /^dv\/checkers\//) {
    cover = label SUBSEP file
    cover_hits[cover] += count
    if (!((cover, instance) in cover_instance)) {
      cover_instance[cover, instance] = 0
      instances[cover]++
    }
    if (count > 0 && cover_instance[cover, instance] == 0) instances_hit[cover]++
    cover_instance[cover, instance] += count
  }
}

END {
  sorter = "sort -t: -k1,1 -k2,2n > " uncovered
  file_count = 0
  for (point in points) {
    split(point, key, SUBSEP)
    place = key[1] ":" key[2]
    if (place in reason) {
      waived[place]++
      continue
    }
    if (!(key[1] in seen)) {
      seen[key[1]] = 1
      files[++file_count] = key[1]
    }
    total[key[1], key[4]]++
    all_total[key[4]]++
    if (points[point] > 0) {
      hit[key[1], key[4]]++
      all_hit[key[4]]++
    } else {
      printf "%s  %-6s %-10s %s\n", place, key[4], key[5], source_line(key[1], key[2]) | sorter
    }
  }
  close(sorter)
  for (place in reason) {
    if (!(place in waived)) {
      printf "error: waiver %s matches no coverage point\n", place > "/dev/stderr"
      failed = 1
    }
  }

  for (i = 2; i <= file_count; i++) {
    name = files[i]
    for (j = i - 1; j >= 1 && files[j] > name; j--) files[j + 1] = files[j]
    files[j + 1] = name
  }

  rule = "================================================================================"
  print rule > summary
  print "RTL coverage summary" > summary
  print rule > summary
  print "Unit tests:        " units > summary
  print "Top-level tests:   " tops > summary
  print "Known failures:    " (skipped == "" ? "none" : skipped " (not run)") > summary
  print "Failed tests:      " (failures == "" ? "none" : failures " (data left out)") > summary
  print "" > summary
  print "Counted: Verilator --coverage-line points on the files under rtl/. A line" > summary
  print "point is one block of procedural statements or one case item, and continuous" > summary
  print "assignments carry none. Branch points are the two arms of every if and of" > summary
  print "every ?: operator. A point is counted once per source location and is covered" > summary
  print "when any instance hit it in any test. Toggle and expression coverage were not" > summary
  print "collected. The testbench, checkers and macro model are left out of the" > summary
  print "figures." > summary
  print "" > summary
  printf "%-34s %15s %8s %15s %8s\n", "File", "Line hit/total", "Line", "Branch hit/total", "Branch" > summary
  for (i = 1; i <= file_count; i++) {
    name = files[i]
    printf "%-34s %7d / %5d %7.1f%% %8d / %5d %7.1f%%\n", name, \
      hit[name, "line"], total[name, "line"], pct(hit[name, "line"], total[name, "line"]), \
      hit[name, "branch"], total[name, "branch"], pct(hit[name, "branch"], total[name, "branch"]) > summary
  }
  printf "%-34s %7d / %5d %7.1f%% %8d / %5d %7.1f%%\n", "Total", \
    all_hit["line"], all_total["line"], pct(all_hit["line"], all_total["line"]), \
    all_hit["branch"], all_total["branch"], pct(all_hit["branch"], all_total["branch"]) > summary
  printf "%-34s %7d / %5d %7.1f%%\n", "Total line+branch", \
    all_hit["line"] + all_hit["branch"], all_total["line"] + all_total["branch"], \
    pct(all_hit["line"] + all_hit["branch"], all_total["line"] + all_total["branch"]) > summary
  print "" > summary

  waiver_count = 0
  for (place in waived) waiver_count++
  if (waiver_count == 0) {
    print "Waivers: none" > summary
  } else {
    print "Waivers:" > summary
    for (place in waived) printf "  %-34s %s\n", place, reason[place] > summary
  }
  print "Uncovered points are listed in " uncovered "." > summary
  print "" > summary

  cover_count = 0
  for (cover in cover_hits) covers[++cover_count] = cover
  for (i = 2; i <= cover_count; i++) {
    name = covers[i]
    for (j = i - 1; j >= 1 && covers[j] > name; j--) covers[j + 1] = covers[j]
    covers[j + 1] = name
  }
  print "Cover properties of the checkers (hits summed over instances and tests):" > summary
  printf "  %-24s %-40s %9s %10s\n", "Cover", "Checker", "Instances", "Hits" > summary
  never = 0
  for (i = 1; i <= cover_count; i++) {
    split(covers[i], key, SUBSEP)
    printf "  %-24s %-40s %4d / %-3d %10d\n", key[1], key[2], instances_hit[covers[i]], \
      instances[covers[i]], cover_hits[covers[i]] > summary
    if (cover_hits[covers[i]] == 0) missed[++never] = key[1] " in " key[2]
  }
  print "" > summary
  if (never == 0) {
    print "Cover properties never hit: none" > summary
  } else {
    print "Cover properties never hit (" never " of " cover_count "):" > summary
    for (i = 1; i <= never; i++) print "  " missed[i] > summary
  }
  print "" > summary

  line_ok = all_total["line"] > 0 && 100 * all_hit["line"] >= threshold * all_total["line"]
  branch_ok = all_total["branch"] > 0 && 100 * all_hit["branch"] >= threshold * all_total["branch"]
  if (cover_count == 0) {
    print "error: the coverage data holds no cover property of the checkers" > "/dev/stderr"
    failed = 1
  }
  if (!line_ok || !branch_ok || failures != "") failed = 1
  printf "Result: %s (line %.1f%%, branch %.1f%%, threshold %d%% each)\n", \
    failed ? "FAIL" : "PASS", pct(all_hit["line"], all_total["line"]), \
    pct(all_hit["branch"], all_total["branch"]), threshold > summary
  close(summary)
  exit failed
}
endef
export COV_SUMMARY_AWK
