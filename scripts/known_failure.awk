# Known-failure verdict of one run: awk -v name=N -v run=N/SEED -v logfile=LOG -f this LIST
# A list line is: name "failure text" ["failure text" ...] reason. The run is excused only when
# every ERROR or FATAL line of its log, other than the testbench's closing count, holds one of the
# line's failure texts. Prints nothing for a run that is not listed, "named <reason>" for a
# listed failure, and "other <line>" for a log that shows anything else or no error at all.
BEGIN {
  FS = "\""
}

/^[[:space:]]*(#|$)/ {
  next
}

{
  split($1, words, " ")
  if (words[1] != name && words[1] != run) next
  texts = 0
  for (field = 2; field < NF; field += 2) text[++texts] = $field
  reason = $NF
  sub(/^[[:space:]]+/, "", reason)
  found = 1
  exit
}

END {
  if (!found) exit
  if (texts == 0) {
    print "other the list line names no failure text"
    exit
  }
  errors = 0
  while ((getline line < logfile) > 0) {
    if (line !~ /^(ERROR|FATAL):/ || line ~ /TEST FAILED with [0-9]+ errors$/) continue
    errors++
    named = 0
    for (i = 1; i <= texts; i++) if (index(line, text[i]) > 0) named = 1
    if (!named) {
      print "other " line
      exit
    }
  }
  if (errors == 0) print "other no error line in the log"
  else print "named " reason
}
