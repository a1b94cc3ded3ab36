#!/usr/bin/env bash
# Run one CI job and record its wall and CPU time
set -uo pipefail

name=$1
shift
folder=${BUILD:-build}/times
mkdir -p "$folder"

start=$(date +%s.%N)
status=0
"$@" || status=$?
end=$(date +%s.%N)

# Add up the user and system time of every finished child, which includes
# the compilers, simulators and solvers that the job waited for. The times
# builtin must run in this shell, because a subshell has no children of its own.
times > "$folder/$name.cpu"
read -r user system < <(tail -n 1 "$folder/$name.cpu" | awk '{
  for (field = 1; field <= 2; field++) {
    split($field, part, /[ms]/)
    seconds[field] = part[1] * 60 + part[2]
  }
  print seconds[1], seconds[2]
}')
rm -f "$folder/$name.cpu"
echo "$start $end $user $system $status" > "$folder/$name"
exit $status
