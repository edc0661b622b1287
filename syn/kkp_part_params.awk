# =============================================================================
# kkp_part_params.awk : parameters of kept instances in a top netlist
# =============================================================================

# Variable expect: one word per kept module, the module and the parameters
# that it was built with (kkp_itr_est:LANES=8,READERS=2, or the module and a
# colon for none). The top netlist names each instance of a kept module with the
# parameters of its RTL instance. Each set must equal the one that the module
# was built with, and is then taken off, because the module's own netlist has
# none. Any other set stops the run.

function value_of(text) {
  if (text ~ /^32'sh[0-9a-fA-F]+$/ || text ~ /^32'h[0-9a-fA-F]+$/) {
    sub(/^32's?h/, "", text)
    number = 0
    for (k = 1; k <= length(text); k++) {
      number = number * 16 + index("0123456789abcdef", tolower(substr(text, k, 1))) - 1
    }
    return number
  }
  return text
}

BEGIN {
  count = split(expect, words, " ")
  for (i = 1; i <= count; i++) {
    split(words[i], halves, ":")
    wanted[halves[1]] = halves[2]
  }
  failed = 0
}

# Instances with no parameters take the defaults, which the check can't see
/^[ \t]+[A-Za-z_][A-Za-z0-9_$]* [^#]/ && ($1 in wanted) && wanted[$1] != "" {
  printf "%s is built with (%s) but an instance gives no parameters\n", $1, wanted[$1] > "/dev/stderr"
  failed = 1
}

/^[ \t]+[A-Za-z_][A-Za-z0-9_$]* #\(/ {
  cell = $1
  if (cell in wanted) {
    start = index($0, "#(")
    depth = 0
    for (j = start + 1; j <= length($0); j++) {
      c = substr($0, j, 1)
      if (c == "(") depth++
      if (c == ")") depth--
      if (depth == 0) break
    }
    list = substr($0, start + 2, j - start - 2)
    pairs = split(list, items, /, */)
    for (p = 1; p <= pairs; p++) {
      name = items[p]
      sub(/^\./, "", name)
      sub(/\(.*/, "", name)
      given = items[p]
      sub(/^[^(]*\(/, "", given)
      sub(/\)$/, "", given)
      items[p] = name "=" value_of(given)
    }
    # Sorted, as the expected list is
    for (p = 2; p <= pairs; p++) {
      for (q = p; q > 1 && items[q - 1] > items[q]; q--) {
        held = items[q]
        items[q] = items[q - 1]
        items[q - 1] = held
      }
    }
    found = ""
    for (p = 1; p <= pairs; p++) {
      found = found (p > 1 ? "," : "") items[p]
    }
    if (found != wanted[cell]) {
      printf "%s is built with (%s) but its instance gives (%s)\n", cell, wanted[cell], found > "/dev/stderr"
      failed = 1
    }
    $0 = substr($0, 1, start - 1) substr($0, j + 2)
  }
}

{
  print
}

END {
  exit failed
}
