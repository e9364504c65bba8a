#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh TABLE UNIT...
#        run_mutants.sh --check TABLE
#
# Each mutant of the named units is applied to its own copy of the tree and
# its make target is run there, several at once. A failing test kills the
# mutant. A copy that does not build, a line that is gone or found more than
# once, and a wall-clock time-out are reported and fail the run, because none
# of them is a kill. --check only finds the line of every mutant.
set -euo pipefail

root="$(pwd)"
work="$(realpath -m "${MUTANT_WORK:-build/mutants}")"
cores="$(nproc 2>/dev/null || echo 2)"
jobs="${MUTANT_JOBS:-$(( cores > 3 ? cores / 2 : 1 ))}"

# Build folders and the work folder stay out of the copies
excludes=(--exclude=./.git --exclude=./build --exclude='./build_*')
for folder in "${MUTANT_BUILD:-}" "${work}"; do
  [[ -n "${folder}" ]] || continue
  folder="$(realpath -m --relative-to="${root}" "${folder}")"
  [[ "${folder}" == ..* || "${folder}" == /* ]] || excludes+=("--exclude=./${folder}")
done

# The copies are built by make of their own, so nothing of a calling make may
# leak into them, BUILD above all.
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

# Verilator builds of the copies share one compiler cache when ccache is there,
# because most of the C++ of a mutant is the same as that of the test build.
# Paths are hashed relative to each copy, so a copy hits what the tree built.
if [[ -z "${OBJCACHE:-}" ]] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR="${CCACHE_DIR:-${work}/ccache}"
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime"
fi

# -----------------------------------------------------------------------------
# Line lookup
# -----------------------------------------------------------------------------
# locate FILE LINE OLD prints the line that holds OLD: the recorded one while it
# still reads OLD, or else the only line of the file that does. The code is
# compared without its comment and surrounding blanks, as the draw takes it.
locate() {
  MUTANT_OLD="$3" awk -v line="$2" '
    {
      text = $0
      sub(/\/\/.*$/, "", text)
      gsub(/^[ \t]+|[ \t\r]+$/, "", text)
      if (text == ENVIRON["MUTANT_OLD"]) {
        found++
        where = NR
        if (NR == line) same = 1
      }
    }
    END {
      if (same) print "same", line
      else if (found == 1) print "moved", where
      else if (found == 0) print "gone", 0
      else print "ambiguous", found
    }' "$1"
}

# the table row of one mutant
row_fields() {
  local table="$1" wanted="$2"
  awk -F '\t' -v id="${wanted}" '$1 == id { print; exit }' "${table}"
}

check_table() {
  local table="$1" bad=0
  local id unit file line kind old new target verdict where
  while IFS=$'\t' read -r id unit file line kind old new target; do
    [[ "${id}" == "id" ]] && continue
    if [[ ! -f "${root}/${file}" ]]; then
      echo "${id} ${unit} GONE ${file} does not exist"
      bad=1
      continue
    fi
    read -r verdict where < <(locate "${root}/${file}" "${line}" "${old}")
    case "${verdict}" in
      same)  echo "${id} ${unit} same ${file}:${line}" ;;
      moved) echo "${id} ${unit} moved ${file}:${line} to line ${where}" ;;
      gone)  echo "${id} ${unit} GONE ${file}:${line} no line reads as in the table"; bad=1 ;;
      *)     echo "${id} ${unit} AMBIGUOUS ${file}:${line} old text found on ${where} lines"; bad=1 ;;
    esac
  done < "${table}"
  return "${bad}"
}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------
run_one() {
  local table="$1" wanted="$2"
  local id unit file line kind old new target
  IFS=$'\t' read -r id unit file line kind old new target < <(row_fields "${table}" "${wanted}")

  local copy="${work}/${id}"
  rm -rf "${copy}"
  mkdir -p "${copy}"
  tar -C "${root}" "${excludes[@]}" -cf - . | tar -C "${copy}" -xf -

  local verdict where note=""
  if [[ ! -f "${copy}/${file}" ]]; then
    echo "${id} ${unit} NOLINE ${file} does not exist"
    return
  fi
  read -r verdict where < <(locate "${copy}/${file}" "${line}" "${old}")
  case "${verdict}" in
    same)  ;;
    moved) note=" (line moved from ${line} to ${where})"; line="${where}" ;;
    gone)  echo "${id} ${unit} NOLINE ${file}:${line} no line reads as in the table"; return ;;
    *)     echo "${id} ${unit} AMBIGUOUS ${file}:${line} old text found on ${where} lines"; return ;;
  esac

  MUTANT_LINE="${line}" MUTANT_NEW="${new}" python3 - "${copy}/${file}" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["MUTANT_LINE"]) - 1
indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUTANT_NEW"]
open(path, "w").write("\n".join(lines))
PY

  export CCACHE_BASEDIR="${copy}"

  # the test's own binary, which may be another test's build
  if ! make -C "${copy}" -s BUILD=build "build-${target}" > "${copy}/build.log" 2>&1; then
    echo "${id} ${unit} NOBUILD${note} see ${copy}/build.log"
    return
  fi

  local status=0
  timeout "${MUTANT_TIMEOUT:-1200}" make -C "${copy}" -s BUILD=build "${target}" \
    > "${copy}/run.log" 2>&1 || status=$?
  if [[ ${status} -eq 124 ]]; then
    echo "${id} ${unit} TIMEOUT${note} wall clock, not a kill"
  elif [[ ${status} -ne 0 ]]; then
    echo "${id} ${unit} KILLED by ${target}${note}"
    rm -rf "${copy}"
  else
    echo "${id} ${unit} SURVIVED ${target}${note}"
  fi
}

# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
if [[ "${1:-}" == "--one" ]]; then
  run_one "$2" "$3"
  exit 0
fi

if [[ "${1:-}" == "--check" ]]; then
  check_table "$2"
  exit $?
fi

table="$1"
shift
units=" $* "
mkdir -p "${work}"

ids=()
while IFS=$'\t' read -r id unit _; do
  [[ "${id}" == "id" ]] && continue
  [[ "${units}" == *" ${unit} "* ]] && ids+=("${id}")
done < "${table}"
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "error: no mutants of units:${units}" >&2
  exit 1
fi

export MUTANT_WORK="${work}"
printf '%s\n' "${ids[@]}" |
  xargs -P "${jobs}" -I{} bash "$0" --one "${table}" {} | tee "${work}/results.txt"

# a survivor listed in the waiver file next to the table, with its reason,
# does not fail the run
waivers="$(dirname "${table}")/waivers.tsv"
waived=0
while read -r id unit verdict _; do
  if [[ "${verdict}" == "SURVIVED" ]] && [[ -f "${waivers}" ]] &&
    cut -f1 "${waivers}" | grep -qx "${id}"; then
    echo "${id} ${unit} waived: $(grep "^${id}"$'\t' "${waivers}" | cut -f2)"
    waived=$((waived + 1))
  fi
done < "${work}/results.txt"

killed=$(grep -c ' KILLED ' "${work}/results.txt" || true)
moved=$(grep -c 'line moved from' "${work}/results.txt" || true)
total=${#ids[@]}
echo "mutants: ${killed} of ${total} killed, ${waived} waived, ${moved} on moved lines"
[[ $((killed + waived)) -eq ${total} && ${waived} -le 2 ]]
