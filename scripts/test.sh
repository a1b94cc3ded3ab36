#!/usr/bin/env bash
# Build or run one Verilator test, or summarize all results
set -euo pipefail

build=${BUILD:-build}
seed=${SEED:-1}
known_issues=${KNOWN_ISSUES:-dv/known_issues.txt}
mode=$1
shift

sim_folder=$build/sim
test_folder=$build/test

case $mode in
  build)
    # Build one model from random initial state with assertions on. Every
    # model counts lines, branches, cover properties and covergroup bins, so
    # that one run of a test gives both its result and its coverage.
    key=$1
    top=$2
    list=$3
    optimization=${4:--O1}
    directory=$sim_folder/$key

    # Start afresh when the optimization level changes, because the generated
    # makefile does not track it
    if [[ -f $directory/optimization && $(cat "$directory/optimization") != "$optimization" ]]; then
      rm -rf "$directory"
    fi
    mkdir -p "$directory"
    echo "$optimization" > "$directory/optimization"
    echo NOBUILD > "$directory/status"
    [[ -f $list ]] || { echo "[$key] FAIL: file list $list is missing"; exit 0; }
    echo "[$key] building $top from $list at $optimization"

    # Compile in the calling make's job slots when it shares them, so one large
    # model gets every core that the other builds leave idle; else on BUILD_JOBS
    compile_jobs=(-j "${BUILD_JOBS:-1}")
    [[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && compile_jobs=()

    # Run-once code is never optimized, because compile time dominates for the
    # large models. ccache lets a mutant copy reuse every object file that its
    # one changed line leaves alone.
    compile_options=("OPT_FAST=$optimization" OPT_SLOW=-O0)
    command -v ccache >/dev/null && compile_options+=(OBJCACHE=ccache)

    start=$(date +%s)
    if verilator --cc --exe --main --assert --timing -Wno-fatal --x-assign unique \
      --x-initial unique --coverage-line --coverage-user --Mdir "$directory" --top-module "$top" \
      -f "$list" >"$directory/build.log" 2>&1; then
      verilated=$(date +%s)
      echo "[$key] verilated in $((verilated - start)) s, compiling"
      if make --no-print-directory "${compile_jobs[@]}" -C "$directory" -f "V$top.mk" \
        "${compile_options[@]}" >>"$directory/build.log" 2>&1; then
        echo OK > "$directory/status"
        echo "[$key] built in $(($(date +%s) - start)) s (C++ $(($(date +%s) - verilated)) s)"

        # Keep only the model and its notes, because the sources and objects of
        # every model and mutant copy together would fill the disk. ccache
        # still holds the objects for the next build.
        find "$directory" -type f ! -name "V$top" ! -name build.log ! -name status \
          ! -name optimization -delete
      else
        tail -n 20 "$directory/build.log" | sed "s/^/[$key] /"
        echo "[$key] FAIL: C++ build error, log in $directory/build.log"
      fi
    else
      tail -n 20 "$directory/build.log" | sed "s/^/[$key] /"
      echo "[$key] FAIL: build error, log in $directory/build.log"
    fi
    ;;

  run)
    # Run on a fixed seed. A pass needs a clean exit and a PASS line, and a
    # RATE MISS line counts only when no check, assertion or exit failed.
    name=$1
    key=$2
    top=$3
    shift 3
    directory=$test_folder/$name
    rm -rf "$directory"
    mkdir -p "$directory"
    if [[ $(cat "$sim_folder/$key/status" 2>/dev/null) != OK ]]; then
      echo NOBUILD > "$directory/result"
      echo "[$name] FAIL: its model $key did not build"
      exit 0
    fi
    echo FAIL > "$directory/result"
    echo "[$name] running $top with seed $seed $*"
    status=0
    start=$(date +%s)
    timeout "${TEST_TIMEOUT:-900}" "$sim_folder/$key/V$top" +verilator+rand+reset+2 \
      "+verilator+seed+$seed" "+verilator+coverage+file+$directory/coverage.dat" "$@" 2>&1 | tee "$directory/run.log" | sed "s/^/[$name] /" ||
      status=$?
    seconds=$(($(date +%s) - start))
    echo "$seconds" > "$directory/seconds"
    clean=no
    [[ $status -eq 0 ]] && ! grep -qE '^FAIL|%Error|%Fatal' "$directory/run.log" && clean=yes
    passes=$(grep -c '^PASS' "$directory/run.log" || true)
    rate_lines=$(grep -c '^RATE MISS: ' "$directory/run.log" || true)
    missed=$(sed -n 's/^RATE MISS: [^ ]* (\([a-z0-9_ ]*\))$/\1/p' "$directory/run.log")
    if [[ $clean == yes && $passes -gt 0 && $rate_lines -eq 0 ]]; then
      echo PASS > "$directory/result"
      echo "[$name] PASS in $seconds s"
    elif [[ $clean == yes && $passes -eq 0 && $rate_lines -eq 1 && -n $missed ]]; then
      echo "RATE $missed" > "$directory/result"
      echo "[$name] FAIL on rate checks alone ($missed) in $seconds s, log in $directory/run.log"
    elif [[ $status -eq 124 ]]; then
      echo TIMEOUT > "$directory/result"
      echo "[$name] FAIL: wall-clock time-out after $seconds s, log in $directory/run.log"
    else
      echo "[$name] FAIL (exit $status) in $seconds s, log in $directory/run.log"
    fi
    ;;

  summary)
    # One line per test, then the closing count. A listed test counts as a
    # known issue only when its run missed rate checks that its entry names
    # and failed nothing else.
    [[ $# -gt 0 ]] || { echo "test: no test is registered"; echo "0 passed, 1 failed"; exit 1; }
    declare -A reasons
    declare -A rate_checks
    entries=$(python3 "$(dirname "$0")/known_issues.py" "$known_issues" "$@") || {
      echo "test: $known_issues cannot be parsed"
      echo "0 passed, $# failed"
      exit 1
    }
    while IFS=$'\t' read -r name checks reason; do
      [[ -n $name ]] || continue
      reasons[$name]=$reason
      rate_checks[$name]=${checks#-}
    done <<<"$entries"
    passed=0
    failed=0
    known=0
    for name in "$@"; do
      result=$(cat "$build/test/$name/result" 2>/dev/null || echo MISSING)
      [[ -n $result ]] || result=MISSING
      listed=${reasons[$name]+yes}
      reason=${reasons[$name]:-}
      named=${rate_checks[$name]:-}

      # Find the missed rate checks that the entry does not name, and the
      # named ones that were not missed
      unnamed=""
      unmissed=""
      if [[ $result == RATE\ * ]]; then
        for check in ${result#RATE }; do
          [[ " $named " == *" $check "* ]] || unnamed+=" $check"
        done
        for check in $named; do
          [[ " ${result#RATE } " == *" $check "* ]] || unmissed+=" $check"
        done
      fi

      if [[ $result == PASS && -n $listed ]]; then
        echo "  PASS         $name (listed as a known issue but passes: remove it from $known_issues)"
        passed=$((passed + 1))
      elif [[ $result == PASS ]]; then
        echo "  PASS         $name"
        passed=$((passed + 1))
      elif [[ -n $listed && $result == RATE\ * && -n $named && -z $unnamed ]]; then
        echo "  KNOWN ISSUE  $name ($result${unmissed:+, not missed:$unmissed}): $reason"
        known=$((known + 1))
      elif [[ -n $listed && -z $named ]]; then
        echo "  FAIL         $name ($result, logs in $build/test/$name; its entry in $known_issues names no rate check)"
        failed=$((failed + 1))
      elif [[ -n $listed ]]; then
        echo "  FAIL         $name ($result, logs in $build/test/$name; listed only for a miss of $named)"
        failed=$((failed + 1))
      else
        echo "  FAIL         $name ($result, logs in $build/test/$name)"
        failed=$((failed + 1))
      fi
    done
    echo "known issues: $known"
    echo "$passed passed, $failed failed"
    [[ $failed -eq 0 ]]
    ;;

  *)
    echo "usage: test.sh build KEY TOP LIST [OPTIMIZATION] | run NAME KEY TOP [ARGS] | summary NAMES" >&2
    exit 2
    ;;
esac
