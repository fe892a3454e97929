#!/usr/bin/env bash
# Run a command in a session of its own and stop it above a memory cap: memcap.sh <GB> <command>...
set -u
cap_kb=$(($1 * 1048576))
shift

setsid "$@" &
leader=$!
trap 'kill -TERM -- -$leader 2>/dev/null' TERM INT

# The resident sizes of every process in the session are added up once a
# second, because a tool may start helpers (ABC under Yosys) of its own.
while kill -0 "$leader" 2>/dev/null; do
  used=$(ps -o rss= -s "$leader" 2>/dev/null | awk '{ sum += $1 } END { print sum + 0 }')
  if (( used > cap_kb )); then
    echo "memcap: $* went over $((cap_kb / 1048576)) GB and was stopped" >&2
    kill -KILL -- -"$leader" 2>/dev/null
    break
  fi
  sleep 1
done
wait "$leader"
