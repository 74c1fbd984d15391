# Verdict of one test run from its exit code and its log, shared by the suite and coverage runners.
# pass: exit 0, a line "N passed, 0 failed" with N > 0, and no count line with failures.
# stated: it ran to its count lines within the time limit and every failure they count has a
# line of its own, "MISSED ..." with the figure of a missed target or "test NAME FAILED" for a
# failing top-level case. Only such a run of a test on the known-failures list is excused.
# fail: anything else, such as a build failure, a crash, a fired assertion or a time-out.
test_status() {
  local code=$1 log=$2 counted stated
  if [[ $code -eq 0 ]] &&
     grep -Eq '^[A-Za-z]*:? *[1-9][0-9]* passed, 0 failed' "$log" &&
     ! grep -Eq 'passed, [1-9][0-9]* failed' "$log"; then
    echo pass
    return
  fi
  counted=$(awk 'match($0, /[0-9]+ passed, [0-9]+ failed/) {
                   split(substr($0, RSTART, RLENGTH), count, " "); total += count[3] }
                 END { print total + 0 }' "$log")
  stated=$(grep -Ec '^MISSED |^test [^ ]+ FAILED' "$log")
  if [[ $code -ne 124 && $counted -gt 0 && $counted -eq $stated ]]; then
    echo stated
  else
    echo fail
  fi
}
