#!/bin/sh
# Succeeds when the name given is listed in dv/tests/known_issues.txt
awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' dv/tests/known_issues.txt
