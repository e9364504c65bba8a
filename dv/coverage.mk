# =============================================================================
# coverage.mk : line, branch and cover point coverage
# =============================================================================
# Included from the top Makefile ahead of the test rules. Every simulation
# binary of make test carries coverage, and make coverage merges the data that
# its runs left. Figures count the files under rtl/ only.

COV_DIR       := $(BUILD)/coverage
COV_WAIVERS   := dv/coverage_waivers.txt
COV_POINTS    := dv/tb/cover_points.txt dv/tcpm/tb/cover_points.txt
COV_THRESHOLD := 90
COV_FLAGS     := --coverage-line --coverage-user
COV_CONFIG    := $(COV_DIR)/coverage.vlt
COV_MERGED    := $(COV_DIR)/merged.dat
COV_SUMMARY   := $(COV_DIR)/summary.txt
COV_UNCOVERED := $(COV_DIR)/uncovered.txt
VERILATOR_COV ?= verilator_coverage

# runs as target|binary|output prefix, from the Makefile and tb.mk
COV_RUNS      = $(UNIT_RUNS) $(TB_RUNS) $(TCPM_TB_RUNS)
COV_BINARIES  = $(sort $(foreach run,$(COV_RUNS),$(word 2,$(subst |, ,$(run)))))

# A data file without a single point from rtl/ means the run recorded nothing.
cov_has_rtl = { test -s $(1) && grep -q $$'\x01f\x02rtl/' $(1); }

.PHONY: coverage cov-config-force

# -----------------------------------------------------------------------------
# Build options
# -----------------------------------------------------------------------------
# Files under dv/ get no line points, because a point inside a checker
# function called under $past is a side effect that Verilator refuses. Cover
# properties stay. The file is rewritten only when its text changes, so the
# binaries are not rebuilt for nothing.
$(COV_CONFIG): cov-config-force
	@mkdir -p $(COV_DIR)
	@printf '`verilator_config\ncoverage_off -file "dv/*"\n' > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

# -----------------------------------------------------------------------------
# Merge and summary
# -----------------------------------------------------------------------------
# Binaries out of date are rebuilt first. A run whose result is missing or
# older than its binary is run again, and a run that did not pass leaves its
# data out and fails the check. The order-only prerequisite keeps make test
# coverage from starting the merge before the tests.
coverage: | $(filter test test-%,$(MAKECMDGOALS))
	@$(call need,$(VERILATOR_COV))
	@$(MAKE) --no-print-directory $(COV_BINARIES) > /dev/null \
	  || { echo "error: a test binary does not build" >&2; exit 1; }
	@missing=""; \
	  for run in $(foreach run,$(COV_RUNS),'$(run)'); do \
	    IFS='|' read -r target binary prefix <<< "$$run"; \
	    [[ -f $$prefix.status && $$prefix.status -nt $$binary ]] || missing="$$missing $$target"; \
	  done; \
	  if test -n "$$missing"; then \
	    echo "coverage: no current result of$$missing, running them"; \
	    $(MAKE) --no-print-directory -k $$missing || true; \
	  fi
	@mkdir -p $(COV_DIR)
	@data=""; failed=""; \
	  for run in $(foreach run,$(COV_RUNS),'$(run)'); do \
	    IFS='|' read -r target binary prefix <<< "$$run"; \
	    result=$$(cat $$prefix.status 2>/dev/null || echo "not run"); \
	    if [[ "$$result" == pass ]] && ! $(call cov_has_rtl,$$prefix.dat); then result="no coverage data"; fi; \
	    if [[ "$$result" == pass ]]; then data="$$data $$prefix.dat"; \
	    else failed="$$failed$${failed:+, }$$target ($$result)"; fi; \
	  done; \
	  test -n "$$data" || { echo "error: no test left coverage data" >&2; exit 1; }; \
	  $(VERILATOR_COV) --write $(COV_MERGED) $$data; \
	  $(call cov_has_rtl,$(COV_MERGED)) || { echo "error: $(COV_MERGED) holds no coverage of the RTL" >&2; exit 1; }; \
	  rm -rf $(COV_DIR)/annotated; \
	  $(VERILATOR_COV) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  status=0; \
	  awk -v waivers="$(COV_WAIVERS)" -v points="$(COV_POINTS)" -v summary=$(COV_SUMMARY) \
	    -v uncovered=$(COV_UNCOVERED) -v threshold=$(COV_THRESHOLD) \
	    -v units="$(strip $(TESTS))" -v tops="$(strip $(TB_CI_TESTS))" \
	    -v monitor_tests="$(strip $(patsubst test-tcpm-%,%,$(TCPM_TEST_TARGETS)))" \
	    -v skipped="$(strip $(filter $(TB_KNOWN_FAIL),$(TB_TESTS) $(TB_SMALL_TESTS)) \
	      $(addprefix tcpm-,$(TCPM_KNOWN_FAIL)))" -v failures="$$failed" \
	    "$$COV_SUMMARY_AWK" $(COV_MERGED) || status=$$?; \
	  cat $(COV_SUMMARY); \
	  exit $$status

# -----------------------------------------------------------------------------
# Summary program
# -----------------------------------------------------------------------------
# Points of type line (blocks and case items) and branch (if and ?: arms) are
# keyed by file, line, column and kind without the instance, so a point is
# covered when any instance hit it in any test. Cover properties of the
# checkers and the testbench are keyed by label and file and summed over
# instances.
#
# A waiver reads rtl/<file>:<line> "<text of the line>" <reason>. It is placed
# on the recorded line when that line still reads as quoted, and otherwise on
# the one line of the file that does. A waiver whose text is gone or found
# twice, or whose line has no point left unhit, fails the check. Only the
# unhit points of a waived line are left out.
define COV_SUMMARY_AWK
function pct(hit, total) {
  return total ? 100.0 * hit / total : 100.0
}

function trim(text) {
  gsub(/^[ \t]+|[ \t\r]+$$/, "", text)
  return text
}

function load(file,    text, n) {
  if (file in lines) return
  n = 0
  while ((getline text < file) > 0) source[file, ++n] = trim(text)
  close(file)
  lines[file] = n
}

function complain(message) {
  printf "error: %s\n", message > "/dev/stderr"
  failed = 1
}

function read_waivers(    entry, number, place, rest, text, why, file, line, found, n, where) {
  while ((getline entry < waivers) > 0) {
    number++
    entry = trim(entry)
    if (entry == "" || substr(entry, 1, 1) == "#") continue
    place = entry
    sub(/[ \t].*$$/, "", place)
    rest = trim(substr(entry, length(place) + 1))
    if (place == "cover") {
      if (split(rest, field, /[ \t]+/) < 3 || field[1] !~ /^dv\/(tcpm\/)?checkers\/.+\.sv$$/) {
        complain(sprintf("%s line %d needs cover dv/[tcpm/]checkers/<file> <name> <reason>", waivers, number))
        continue
      }
      why = trim(substr(rest, length(field[1]) + 1))
      why = trim(substr(why, length(field[2]) + 1))
      cover_waived[field[2] SUBSEP field[1]] = why
      continue
    }
    text = ""
    if (substr(rest, 1, 1) == "\"" && match(substr(rest, 2), /"[ \t]/)) {
      text = substr(rest, 2, RSTART - 1)
      why = trim(substr(rest, RSTART + 2))
    }
    if (place !~ /^rtl\/.+:[0-9]+$$/ || text == "" || why == "") {
      complain(sprintf("%s line %d needs rtl/<file>:<line> \"<text>\" <reason>", waivers, number))
      continue
    }
    file = place
    sub(/:[0-9]+$$/, "", file)
    line = substr(place, length(file) + 2) + 0
    load(file)
    if (lines[file] == 0) {
      complain(sprintf("waiver %s names a file that cannot be read", place))
      continue
    }
    if (source[file, line] != text) {
      found = 0
      for (n = 1; n <= lines[file]; n++) {
        if (source[file, n] == text) {
          found++
          where = n
        }
      }
      if (found != 1) {
        complain(sprintf("waiver %s: \"%s\" is found %d times in %s", place, text, found, file))
        continue
      }
      moved[file ":" where] = line
      line = where
    }
    reason[file ":" line] = why
    quoted[file ":" line] = text
  }
  close(waivers)
}

function read_points(file,    entry, label) {
  while ((getline entry < file) > 0) {
    entry = trim(entry)
    if (entry == "" || substr(entry, 1, 1) == "#") continue
    label = entry
    sub(/[ \t].*$$/, "", label)
    if (!(label in listed)) plan[++plan_count] = label
    listed[label] = 1
  }
  close(file)
}

function sort_list(list, count,    i, j, name) {
  for (i = 2; i <= count; i++) {
    name = list[i]
    for (j = i - 1; j >= 1 && list[j] > name; j--) list[j + 1] = list[j]
    list[j + 1] = name
  }
}

BEGIN {
  soh = sprintf("%c", 1)
  stx = sprintf("%c", 2)
  failed = 0
  if ((getline entry < waivers) >= 0) {
    close(waivers)
    read_waivers()
  }
  point_files = split(points, point_file, " ")
  for (i = 1; i <= point_files; i++) {
    before = plan_count
    if ((getline entry < point_file[i]) < 0) complain("the cover point list " point_file[i] " cannot be read")
    else {
      close(point_file[i])
      read_points(point_file[i])
      if (plan_count == before) complain("the cover point list " point_file[i] " holds no label")
    }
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
    points_hit[point] += count
  } else if (kind == "user" && file ~ /^dv\/(tcpm\/)?(checkers|tb)\//) {
    cover = label SUBSEP file
    cover_hits[cover] += count
    label_hits[label] += count
    label_found[label] = 1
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
  printf "" > uncovered
  close(uncovered)
  file_count = 0
  for (point in points_hit) {
    split(point, key, SUBSEP)
    place = key[1] ":" key[2]
    if (place in reason) {
      located[place]++
      if (points_hit[point] == 0) {
        waived[place]++
        continue
      }
    }
    if (!(key[1] in seen)) {
      seen[key[1]] = 1
      files[++file_count] = key[1]
    }
    total[key[1], key[4]]++
    all_total[key[4]]++
    if (key[1] ~ /^rtl\/tcpm\//) monitor_total[key[4]]++
    if (points_hit[point] > 0) {
      hit[key[1], key[4]]++
      all_hit[key[4]]++
      if (key[1] ~ /^rtl\/tcpm\//) monitor_hit[key[4]]++
    } else {
      load(key[1])
      printf "%s  %-6s %-10s %s\n", place, key[4], key[5], substr(source[key[1], key[2]], 1, 72) | sorter
    }
  }
  close(sorter)
  waiver_count = 0
  for (place in reason) {
    waiver_count++
    if (!(place in located)) complain("waiver " place " matches no coverage point")
    else if (!(place in waived)) complain("waiver " place " is on a line whose points are all hit")
  }
  sort_list(files, file_count)

  rule = "================================================================================"
  print rule > summary
  print "Coverage summary" > summary
  print rule > summary
  print "Unit tests:        " units > summary
  print "Top-level tests:   " tops > summary
  print "Monitor tests:     " monitor_tests > summary
  print "Known failures:    " (skipped == "" ? "none" : skipped " (not run)") > summary
  print "Failed tests:      " (failures == "" ? "none" : failures " (data left out)") > summary
  print "" > summary
  print "Counted: Verilator --coverage-line points on the files under rtl/. A line" > summary
  print "point is one block of procedural statements or one case item, and continuous" > summary
  print "assignments carry none. Branch points are the two arms of every if and of" > summary
  print "every ?: operator. A point is counted once per source location and is covered" > summary
  print "when any instance hit it in any test, at any size. Toggle and expression" > summary
  print "coverage were not collected. The testbench, checkers and macro model are left" > summary
  print "out of the figures." > summary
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
  printf "%-34s %7d / %5d %7.1f%% %8d / %5d %7.1f%%\n", "TCP monitor (rtl/tcpm)", \
    monitor_hit["line"], monitor_total["line"], pct(monitor_hit["line"], monitor_total["line"]), \
    monitor_hit["branch"], monitor_total["branch"], pct(monitor_hit["branch"], monitor_total["branch"]) > summary
  printf "%-34s %7d / %5d %7.1f%%\n", "Total line+branch", \
    all_hit["line"] + all_hit["branch"], all_total["line"] + all_total["branch"], \
    pct(all_hit["line"] + all_hit["branch"], all_total["line"] + all_total["branch"]) > summary
  print "" > summary

  if (waiver_count == 0) {
    print "Waivers: none" > summary
  } else {
    print "Waivers (unhit points left out of the totals):" > summary
    waiver_count = 0
    for (place in reason) {
      line = place
      sub(/^.*:/, "", line)
      order[++waiver_count] = substr(place, 1, length(place) - length(line)) sprintf("%08d", line) SUBSEP place
    }
    sort_list(order, waiver_count)
    for (i = 1; i <= waiver_count; i++) {
      split(order[i], pieces, SUBSEP)
      place = pieces[2]
      printf "  %-34s %3d points  %s\n", place, waived[place], \
        (place in moved ? "(recorded at line " moved[place] ")" : "") > summary
      printf "    %s\n    %s\n", quoted[place], reason[place] > summary
    }
  }
  print "Uncovered points are listed in " uncovered "." > summary
  print "" > summary

  # cover points of the test plan
  print "Cover points of the test plan (hits summed over instances and tests):" > summary
  printf "  %-32s %12s  %s\n", "Cover point", "Hits", "Result" > summary
  plan_missed = 0
  for (i = 1; i <= plan_count; i++) {
    label = plan[i]
    if (!(label in label_found)) result = "MISSING from the coverage data"
    else if (label_hits[label] == 0) result = "NEVER HIT"
    else result = "hit"
    if (result != "hit") plan_missed++
    printf "  %-32s %12d  %s\n", label, label_hits[label], result > summary
  }
  print "" > summary

  # other cover properties
  cover_count = 0
  for (cover in cover_hits) covers[++cover_count] = cover
  sort_list(covers, cover_count)
  print "Cover properties of the bound checkers:" > summary
  printf "  %-28s %-40s %9s %10s\n", "Cover", "File", "Instances", "Hits" > summary
  never = 0
  for (i = 1; i <= cover_count; i++) {
    split(covers[i], key, SUBSEP)
    if (key[1] in listed) continue
    printf "  %-28s %-40s %4d / %-3d %10d\n", key[1], key[2], instances_hit[covers[i]], \
      instances[covers[i]], cover_hits[covers[i]] > summary
    if (covers[i] in cover_waived) {
      if (cover_hits[covers[i]] > 0) complain("waived cover " key[1] " in " key[2] " is hit")
      waived_list[++waived_count] = key[1] " in " key[2] ": " cover_waived[covers[i]]
    } else if (cover_hits[covers[i]] == 0) {
      missed[++never] = key[1] " in " key[2]
    }
  }
  for (cover in cover_waived) {
    if (!(cover in cover_hits)) {
      split(cover, key, SUBSEP)
      complain("waived cover " key[1] " in " key[2] " is not in the coverage data")
    }
  }
  if (never > 0) {
    print "  Never hit:" > summary
    for (i = 1; i <= never; i++) print "    " missed[i] > summary
  }
  if (waived_count > 0) {
    print "  Waived:" > summary
    for (i = 1; i <= waived_count; i++) print "    " waived_list[i] > summary
  }
  print "" > summary

  line_ok = all_total["line"] > 0 && 100 * all_hit["line"] >= threshold * all_total["line"]
  branch_ok = all_total["branch"] > 0 && 100 * all_hit["branch"] >= threshold * all_total["branch"]
  if (cover_count == 0) complain("the coverage data holds no cover property")
  if (plan_missed > 0) complain("cover points of the test plan not hit: " plan_missed)
  if (never > 0) complain("cover properties of the bound checkers never hit: " never)
  monitor_ok = monitor_total["line"] > 0 && monitor_total["branch"] > 0 && \
    100 * monitor_hit["line"] >= threshold * monitor_total["line"] && \
    100 * monitor_hit["branch"] >= threshold * monitor_total["branch"]
  if (!monitor_ok) complain("the TCP monitor RTL is below the threshold or has no points")
  if (!line_ok || !branch_ok || failures != "") failed = 1
  printf "Result: %s (line %.1f%%, branch %.1f%%, threshold %d%% each, %d of %d cover points hit)\n", \
    failed ? "FAIL" : "PASS", pct(all_hit["line"], all_total["line"]), \
    pct(all_hit["branch"], all_total["branch"]), threshold, plan_count - plan_missed, plan_count > summary
  close(summary)
  exit failed
}
endef
export COV_SUMMARY_AWK
