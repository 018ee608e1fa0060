#!/usr/bin/env bash
# ============================================================================
# test_summary.sh : count test results against known failures
# ============================================================================
# Usage: test_summary.sh RESULTS KNOWN_FAILURES
set -euo pipefail

results=${1:?results file}
known_list=${2:?known failures file}

if [[ ! -f $results ]]; then
    echo "missing results file $results"
    echo "0 passed, 1 failed"
    exit 1
fi
if [[ ! -f $known_list ]]; then
    echo "missing known failures file $known_list"
    echo "0 passed, 1 failed"
    exit 1
fi

# known failures: one test name a line, # starts a comment
declare -A known=()
while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=1
done < "$known_list"

passed=0
failed=0
known_failed=0
while IFS= read -r line; do
    [[ -z $line ]] && continue
    verdict=${line%% *}
    rest=${line#* }
    name=${rest%%:*}
    case $verdict in
        PASS)
            passed=$((passed + 1))
            [[ -n ${known[$name]:-} ]] && echo "note: $name is listed as a known failure but passed"
            ;;
        FAIL)
            if [[ -n ${known[$name]:-} ]]; then
                known_failed=$((known_failed + 1))
                echo "known $line"
            else
                failed=$((failed + 1))
                echo "$line"
            fi
            ;;
        *)
            # an unreadable result line counts as a failure
            failed=$((failed + 1))
            echo "FAIL unreadable result: $line"
            ;;
    esac
done < "$results"

if ((passed + failed + known_failed == 0)); then
    echo "no test results in $results"
    failed=1
fi

if ((known_failed > 0)); then
    echo "$passed passed, $failed failed, $known_failed known"
else
    echo "$passed passed, $failed failed"
fi
((failed == 0))
