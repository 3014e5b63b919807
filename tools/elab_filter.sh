#!/usr/bin/env bash
# Judge the messages of gatesyn lint against the waivers

set -uo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: elab_filter.sh <waivers> <log>"
  exit 2
fi
waivers=$1
log=$2

for file in "$waivers" "$log"; do
  [[ -r $file ]] || { echo "elab: cannot read $file"; exit 1; }
done

# Print what is not waived, and fail on it, on a hidden warning or on an unknown line
awk -F'|' -v waivers="$waivers" '
  function trim(text) {
    gsub(/^[ \t]+|[ \t]+$/, "", text)
    return text
  }

  BEGIN {
    count = 0
    bad = 0
    while ((getline line < waivers) > 0) {
      if (line ~ /^[ \t]*(#|$)/) continue
      fields = split(line, part, "|")
      if (fields != 4 || trim(part[1]) == "" || trim(part[2]) == "" || trim(part[3]) == "" || trim(part[4]) == "") {
        print "elab: malformed waiver: " line
        bad = 1
        continue
      }
      count++
      code[count] = trim(part[1])
      place[count] = trim(part[2])
      word[count] = trim(part[3])
    }
    close(waivers)
    waived = 0
  }

  # Match the waived text as a whole word
  function has_word(text, name,    start, before, after) {
    start = index(text, name)
    while (start > 0) {
      before = (start == 1) ? "" : substr(text, start - 1, 1)
      after = substr(text, start + length(name), 1)
      if (before !~ /[A-Za-z0-9_.]/ && after !~ /[A-Za-z0-9_]/) return 1
      text = substr(text, start + length(name))
      start = index(text, name)
    }
    return 0
  }

  /^generated-by: / { print; next }
  /^Note: \[BASE-008\]/ { next }
  /^Note: \[[A-Z0-9-]+\] [0-9]+ more like these/ {
    print
    print "elab: warnings are hidden, so they cannot be judged"
    bad = 1
    next
  }
  /^Note: / { print; next }
  /^ERROR: / { print; bad = 1; next }
  /^Warning: \[[A-Z0-9-]+\] / {
    text = $0
    sub(/^Warning: \[/, "", text)
    this_code = substr(text, 1, index(text, "]") - 1)
    text = substr(text, index(text, "]") + 2)
    this_place = ""
    if (match(text, /^[^ :]+:[0-9]+: /)) {
      this_place = substr(text, 1, index(text, ":") - 1)
      text = substr(text, RLENGTH + 1)
    }
    for (i = 1; i <= count; i++) {
      if (code[i] == this_code && (place[i] == "*" || place[i] == this_place) && has_word(text, word[i])) {
        waived++
        next
      }
    }
    print
    bad = 1
    next
  }
  {
    print "elab: unknown line: " $0
    bad = 1
  }

  END {
    if (waived > 0) print "elab: " waived " warnings waived"
    exit bad
  }
' "$log"
