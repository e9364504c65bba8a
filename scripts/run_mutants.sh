#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run_mutants.sh TABLE UNIT...
# Each mutant of the named units is applied to its own copy of the tree and
# its make target is run there, several at once. A failing test kills the
# mutant. A copy that does not build, a line that no longer holds the old text
# and a wall-clock time-out are reported and fail the run, because none of
# them is a kill.
set -euo pipefail

root="$(pwd)"
work="${root}/build/mutants"
jobs="${MUTANT_JOBS:-4}"

run_one() {
  local table="$1" wanted="$2"
  local id unit file line kind old new target
  while IFS=$'\t' read -r id unit file line kind old new target; do
    [[ "${id}" == "${wanted}" ]] && break
  done < "${table}"

  local copy="${work}/${id}"
  rm -rf "${copy}"
  mkdir -p "${copy}"
  tar -C "${root}" --exclude=./build --exclude=./.git -cf - . | tar -C "${copy}" -xf -

  # the table line must still hold the old text
  local current
  current="$(sed -n "${line}p" "${copy}/${file}" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')"
  if [[ "${current}" != "${old}" ]]; then
    echo "${id} ${unit} NOLINE ${file}:${line} no longer reads as in the table"
    return
  fi
  MUTANT_LINE="${line}" MUTANT_NEW="${new}" python3 - "${copy}/${file}" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["MUTANT_LINE"]) - 1
indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
lines[number] = indent + os.environ["MUTANT_NEW"]
open(path, "w").write("\n".join(lines))
PY

  local build
  if [[ "${target}" == test-top-* ]]; then
    build="tb-build"
  else
    build="build/test/${target#test-}/Vtest"
  fi
  if ! make -C "${copy}" -s "${build}" > "${copy}/build.log" 2>&1; then
    echo "${id} ${unit} NOBUILD see ${copy}/build.log"
    return
  fi

  local status=0
  timeout "${MUTANT_TIMEOUT:-1200}" make -C "${copy}" -s "${target}" \
    > "${copy}/run.log" 2>&1 || status=$?
  if [[ ${status} -eq 124 ]]; then
    echo "${id} ${unit} TIMEOUT wall clock, not a kill"
  elif [[ ${status} -ne 0 ]]; then
    echo "${id} ${unit} KILLED by ${target}"
    rm -rf "${copy}"
  else
    echo "${id} ${unit} SURVIVED ${target}"
  fi
}

if [[ "${1:-}" == "--one" ]]; then
  run_one "$2" "$3"
  exit 0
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
total=${#ids[@]}
echo "mutants: ${killed} of ${total} killed, ${waived} waived"
[[ $((killed + waived)) -eq ${total} && ${waived} -le 2 ]]
