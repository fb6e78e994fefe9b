# usage: awk [-v check=1] -f dv/known_issues.awk dv/tests/known_issues.txt VERDICTS

# entries of tests, each with the quoted parts of the FAIL line it excuses
FILENAME == ARGV[1] {
  if ($0 ~ /^[ \t]*(#|$)/ || $1 ~ /:/) next
  rest = substr($0, index($0, $1) + length($1))
  sub(/^[ \t]+/, "", rest)
  if (rest !~ /^"[^"]+"/) {
    if (check) printf "FAIL %s: known-issues line %d quotes no failure\n", $1, FNR
    next
  }
  entries++
  entry_name[entries] = $1
  quotes = ""
  while (match(rest, /^"[^"]+"[ \t]*/)) {
    part = substr(rest, 2, RLENGTH - 1)
    sub(/"[ \t]*$/, "", part)
    quotes = quotes (quotes == "" ? "" : SUBSEP) part
    rest = substr(rest, RLENGTH + 1)
  }
  entry_quotes[entries] = quotes
  next
}

# A FAIL line becomes KNOWN where an entry of its name, with or without the build, quotes parts
# that are all in the line, and every assertion that stopped the run is named in one of them.
$1 == "FAIL" {
  text = substr($0, index($0, $2) + length($2))
  name = $2
  sub(/:$/, "", name)
  bare = name
  sub(/^(full|reduced)\//, "", bare)

  stops = split(text, stop, /%Error: /)
  for (i = 1; i <= entries; i++) {
    if (entry_name[i] != name && entry_name[i] != bare) continue
    count = split(entry_quotes[i], quote, SUBSEP)
    known = 1
    for (q = 1; q <= count; q++)
      if (!index(text, quote[q])) known = 0
    for (s = 2; s <= stops; s++) {
      label = stop[s]
      if (match(label, /Assertion failed in [^: ]+/)) {
        label = substr(label, RSTART + 20, RLENGTH - 20)
        sub(/.*\./, "", label)
      }
      named = 0
      for (q = 1; q <= count; q++)
        if (index(quote[q], label)) named = 1
      if (!named) known = 0
    }
    if (known) {
      $0 = "KNOWN" substr($0, 5)
      break
    }
  }
}

{ print }
