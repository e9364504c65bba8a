# =============================================================================
# apply_mutant.awk : write a source file with one table row applied
# =============================================================================
# The row's old text is matched against each line without its comment and
# surrounding blanks, as the draw took it. The recorded line wins while it
# still reads so, else the old text must be found on exactly one line. The
# module is renamed with a _mutant suffix so both versions can be elaborated
# together.
#
# awk -v line=N -v module=NAME -f apply_mutant.awk FILE, with MUTANT_OLD and
# MUTANT_NEW in the environment.

{
  source[NR] = $0
  code = $0
  sub(/\/\/.*$/, "", code)
  gsub(/^[ \t]+|[ \t\r]+$/, "", code)
  if (code == ENVIRON["MUTANT_OLD"]) {
    found++
    where = NR
    if (NR == line) {
      same = 1
    }
  }
}

END {
  if (same) {
    where = line
  } else if (found != 1) {
    printf "error: old text found on %d lines, not one\n", found > "/dev/stderr"
    exit 1
  }

  indent = source[where]
  sub(/[^ \t].*$/, "", indent)
  source[where] = indent ENVIRON["MUTANT_NEW"]

  for (number = 1; number <= NR; number++) {
    text = source[number]
    if (text ~ ("^module " module "([ #(;]|$)")) {
      sub("^module " module, "module " module "_mutant", text)
    }
    print text
  }
}
