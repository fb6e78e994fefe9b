# usage: awk [-v check=1] -f dv/known_issues.awk dv/tests/known_issues.txt VERDICTS

# entries of tests, with the quoted part of the FAIL line each excuses
FILENAME == ARGV[1] {
  if ($0 ~ /^[ \t]*(#|$)/ || $1 ~ /:/) next
  rest = substr($0, index($0, $1) + length($1))
  sub(/^[ \t]+/, "", rest)
  if (rest !~ /^"[^"]+"/) {
    if (check) printf "FAIL %s: known-issues line %d quotes no failure\n", $1, FNR
    next
  }
  close_quote = index(substr(rest, 2), "\"")
  entries++
  entry_name[entries] = $1
  entry_match[entries] = substr(rest, 2, close_quote - 1)
  next
}

# a FAIL line becomes KNOWN where an entry of its name, with or without the build, quotes a part of it
$1 == "FAIL" {
  text = substr($0, index($0, $2) + length($2))
  name = $2
  sub(/:$/, "", name)
  bare = name
  sub(/^(full|reduced)\//, "", bare)

  # two assertions that failed at once are never the one failure an entry names
  if (gsub(/%Error: /, "&", text) > 1) { print; next }
  for (i = 1; i <= entries; i++)
    if ((entry_name[i] == name || entry_name[i] == bare) && index(text, entry_match[i])) {
      $0 = "KNOWN" substr($0, 5)
      break
    }
}

{ print }
