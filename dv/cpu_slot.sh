#!/usr/bin/env bash
# Runs a command on CPUs of its own: cpu_slot.sh LOCK_DIR COUNT COMMAND...
#
# The simulator keeps a second thread busy beside each run, so two runs
# that share two cores cost about half as much again as two runs pinned
# one to a core. Each run takes COUNT of the CPUs that make may use, each
# held by a lock in LOCK_DIR for as long as the command runs.
set -u
lock_dir=$1
count=$2
shift 2
mkdir -p "$lock_dir"

# CPUs this process may run on, from the kernel's list such as 0-3,6
cpus=()
for range in $(sed -n 's/^Cpus_allowed_list:[[:space:]]*//p' /proc/self/status | tr ',' ' '); do
  first=${range%-*}
  last=${range#*-}
  for ((cpu = first; cpu <= last; cpu++)); do
    cpus+=("$cpu")
  done
done
if ((count > ${#cpus[@]})); then
  count=${#cpus[@]}
fi

# Take COUNT locks at once, or none, and try again a second later
while true; do
  taken=()
  fds=()
  for cpu in "${cpus[@]}"; do
    exec {fd}>"$lock_dir/cpu$cpu"
    if flock -n "$fd"; then
      taken+=("$cpu")
      fds+=("$fd")
      if ((${#taken[@]} == count)); then
        break
      fi
    else
      exec {fd}>&-
    fi
  done
  if ((${#taken[@]} == count)); then
    break
  fi
  for fd in "${fds[@]}"; do
    exec {fd}>&-
  done
  sleep 1
done

list=$(
  IFS=,
  echo "${taken[*]}"
)
exec taskset -c "$list" "$@"
