#!/usr/bin/env bash
# =============================================================================
# run_models.sh : model-check the Murphi protocol models
# =============================================================================
#
# Usage: scripts/run_models.sh [run ...]
# MODEL_BUILD_JOBS sets how many checkers are compiled side by side, and
# MODEL_JOBS how many are run side by side (one thread each), two by default.
# Each checker runs on one thread with a limit of 300 s of processor time,
# and a wall-clock limit of 1800 s catches a checker that stops making
# progress on a loaded host.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${MODEL_BUILD_DIR:-$root/build/model}
cpu_limit=300
wall_limit=1800

# =============================================================================
# Configurations: name, model, constant settings
# =============================================================================

configurations=(
  "msg_upgrade  mhn_msg  LINE_COUNT=1 REQUEST_LIMIT=2 CORE_ATOMICS=false IO_REQUESTS=false VICTIM_TOGGLE=false COMPLETION=false"
  "msg_drop     mhn_msg  LINE_COUNT=1 REQUEST_LIMIT=2 ANY_CORE_DROPS=true UPGRADE_AFTER_DROP=true CORE_ATOMICS=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false COMPLETION=false"
  "msg_drop_evict mhn_msg LINE_COUNT=1 REQUEST_LIMIT=2 ANY_CORE_DROPS=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false COMPLETION=false"
  "msg_drop_lines mhn_msg TRACKER_COUNT=1 REQUEST_LIMIT=2 ANY_CORE_DROPS=true UPGRADE_AFTER_DROP=true MAKE_UNIQUE=false OTHER_LINES_CLEAN=true CORE_ATOMICS=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_io       mhn_msg  LINE_COUNT=1 REQUEST_LIMIT=2 CORE_ATOMICS=false CORE_UPGRADES=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_atomic   mhn_msg  LINE_COUNT=1 REQUEST_LIMIT=2 CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_retry    mhn_msg  TRACKER_COUNT=1 REQUEST_LIMIT=2 CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_victim   mhn_msg  TRACKER_COUNT=1 REQUEST_LIMIT=1 CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false ACK_TABLE=false COMPLETION=false"
  "msg_ack      mhn_msg  TRACKER_COUNT=1 REQUEST_LIMIT=2 CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false VICTIM_RESET=false"
  "msg_chain    mhn_msg  TRACKER_COUNT=3 REQUEST_LIMIT=3 OTHER_LINES_CLEAN=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false VICTIM_RESET=false ACK_TABLE=false COMPLETION=false"
  "msg_ack_chain mhn_msg TRACKER_COUNT=3 REQUEST_LIMIT=2 CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false VICTIM_RESET=false"
  "msg_purge    mhn_msg  TRACKER_COUNT=1 REQUEST_LIMIT=1 SHARER_POINTERS=2 PURGE=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_purge_ack mhn_msg TRACKER_COUNT=1 REQUEST_LIMIT=1 SHARER_POINTERS=2 PURGE=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false VICTIM_RESET=false"
  "msg_purge_drain mhn_msg LINE_COUNT=3 TRACKER_COUNT=2 REQUEST_LIMIT=2 LINE_USERS=2 OFFLINE_CORE=1 PURGE=true SILENT_DROPS=false CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false CORE_EVICTIONS=false VICTIM_TOGGLE=false ACK_TABLE=false COMPLETION=false"
  "msg_stash_write mhn_msg LINE_COUNT=1 REQUEST_LIMIT=2 LINE_USERS=2 STASH_WRITES=true STASH_TOGGLE=true CORE_ATOMICS=false IO_REQUESTS=false VICTIM_TOGGLE=false COMPLETION=false"
  "msg_stash_once mhn_msg LINE_COUNT=1 REQUEST_LIMIT=2 LINE_USERS=2 STASH_ONCE_CORE=true STASH_SELF=true ANY_CORE_DROPS=true STASH_TOGGLE=true CORE_ATOMICS=false IO_REQUESTS=false VICTIM_TOGGLE=false COMPLETION=false"
  "msg_stash_offline mhn_msg LINE_COUNT=1 REQUEST_LIMIT=2 LINE_USERS=1 OFFLINE_CORE=0 PURGE=true STASH_WRITES=true STASH_ONCE_IO=true STASH_TOGGLE=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false"
  "msg_stash_victim mhn_msg TRACKER_COUNT=1 REQUEST_LIMIT=2 LINE_USERS=1 STASH_WRITES=true STASH_ONCE_IO=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false ACK_TABLE=false COMPLETION=false"
  "msg_stash_binv mhn_msg TRACKER_COUNT=2 REQUEST_LIMIT=2 LINE_USERS=1 STASH_WRITES=true STASH_ONCE_IO=true CORE_ATOMICS=false CORE_UPGRADES=false IO_REQUESTS=false VICTIM_TOGGLE=false VICTIM_RESET=false"
  "pipe         mhn_pipe"
  "pipe_one_bank mhn_pipe BANK_COUNT=1"
  "pipe_three_sets mhn_pipe SET_COUNT=3 LINES_PER_SET=1 LOOKUP_COUNT=3 ACK_TABLE=false"
)

# =============================================================================
# Variants: name, configuration, edit, expected message (separated by @)
# =============================================================================

# Each variant is a copy with one specification rule taken out, and it passes
# only if the checker stops on the expected message.

variants=(
  "no_coarse_cleanunique_rule@msg_upgrade@/^function CleanUniqueListed/,/^end;/s/return .*;/return Lists(e, r);/@CleanUnique completed without data"
  "drop_upgrade_installs@msg_drop@/^function DropUpgradeKeepsI/,/^end;/s/return true;/return false;/@last write"
  "snponce_marks_clean@msg_io@/^function MarkAfterSnpOnce/,/^end;/s/  return m;/  if m = WbDirty then return WbClean; end; return m;/@last write|stale"
  "early_io_write_completion@msg_io@/^function EarlyWriteCompletion/,/^end;/s/return false;/return op = WriteUniqueFull | op = WriteUniquePtl;/@reused tracker|superset|exclusive ownership|last write"
  "chain_behind_binv@msg_chain@/^function JoinBinvChain/,/^end;/s/return .*;/return true;/@one operation per line|exclusive ownership"
  "request_during_eviction@msg_retry@/^function EvictionDone/,/^end;/s/return .*;/return true;/;/^invariant \"requester waits for its own eviction\"/,/;\$/d@directory superset|last write"
  "no_same_set_stall@pipe@/^function SameSetStall/,/^end;/s/return true;/return false;/@stale row|write of its own set still pending"
  "no_second_choice_check@pipe@/^function SecondChoiceCheck/,/^end;/s/return true;/return false;/@lost or duplicated|held twice"
  "second_pass_keeps_choices@pipe@/^function SecondPassChoosesAgain/,/^end;/s/return true;/return false;/@lost or duplicated|held twice"
  "no_cancel_behind_second_pass@pipe_three_sets@/^function SecondPassCancels/,/^end;/s/return true;/return false;/@stale row"
  "no_cancel_loses_lines@pipe_three_sets@/^function SecondPassCancels/,/^end;/s/return true;/return false;/;/assert row = ram\[s\] \"decision on a stale row\";/d@lost or duplicated|held twice|lock locations"
  "cancel_sent_again_at_once@pipe_three_sets@/^function CancelWaitsACycle/,/^end;/s/return true;/return false;/@one operation per stage|read and write in one bank"
  "no_bank_rule@pipe_one_bank@/^function BankRule/,/^end;/s/return true;/return false;/@read and write in one bank"
  "ack_entry_drops_chain@msg_upgrade@/^function EntryKeepsChain/,/^end;/s/return true;/return false;/@exclusive ownership|superset|last write|one operation per line"
  "ack_entry_drops_lock@msg_ack@/^function EntryKeepsLock/,/^end;/s/return true;/return false;/@lock locations|one operation per line|superset"
  "ack_release_no_wake@msg_ack@/^function AckDropWakes/,/^end;/s/return true;/return false;/@parked trackers are woken"
  "ack_entry_drops_lock_pipe@pipe@/^function EntryKeepsLock/,/^end;/s/return true;/return false;/@lock locations"
  "ack_release_no_wake_pipe@pipe@/^function AckDropWakes/,/^end;/s/return true;/return false;/@parked operations are woken"
  "clear_keeps_no_entry@pipe@/^function ClearKeepsEntry/,/^end;/s/return true;/return false;/@owner parked again"
  "wake_lost_in_pipeline@pipe@/^function WakeReachesLookups/,/^end;/s/return true;/return false;/@parked operations are woken"
  "freeing_not_a_wake_event@pipe@/^function FreeingWakes/,/^end;/s/return true;/return false;/@parked operations are woken"
  "purge_edits_draining@msg_purge_drain@/^function PurgeSkipsDraining/,/^end;/s/return true;/return false;/@one operation per line|directory superset|lock locations|one directory"
  "purge_refills_locked_way@msg_purge@/^function PurgeRefillChecksLock/,/^end;/s/return true;/return false;/@lock locations"
  "purge_keeps_way_pointer@msg_purge@/^procedure PurgeSet/,/^end;/s/way.entry := RemovePointer(way.entry, c);/way.entry := way.entry;/@purged core left in no precise entry"
  "stash_decline_keeps_entry@msg_stash_write@/^function DeclineClearsEntry/,/^end;/s/return true;/return false;/@CleanUnique completed without data"
  "stash_target_not_snooped@msg_stash_write@/^function WriteStashSnoopsTarget/,/^end;/s/return true;/return false;/@directory superset|cached copies|exclusive ownership"
  "stash_accept_during_request@msg_stash_write@/^function DeclinesWhileRequesting/,/^end;/s/return true;/return false;/;/^invariant \"an accepted stash is the one transaction/,/;\$/d@CleanUnique|unexpected|superset|exclusive ownership|last write"
  "stash_offline_unfenced@msg_stash_offline@/^function OfflineFencesOffers/,/^end;/s/return true;/return false;/@offline core holds no line"
  "stash_accept_dropped@msg_stash_offline@/^function AcceptHonoured/,/^end;/s/return true;/return false;/@accepted stash is served"
)

# =============================================================================
# Helpers
# =============================================================================

fail() {
  echo "run_models: $*" >&2
  exit 1
}

for tool in rumur gcc timeout stdbuf sed grep awk; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
mkdir -p "$work"

# Write a configured copy of a model; every named constant must exist.
configure() {
  local name=$1 model=$2
  shift 2
  local source="$root/model/$model.m"
  local copy="$work/$name.m"
  [[ -f "$source" ]] || fail "missing model: $source"
  cp "$source" "$copy"
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    grep -Eq "^  $key +: [^;]+;" "$copy" || fail "$name: no constant $key in $model.m"
    sed -Ei "s/^(  $key +: )[^;]+;/\1$value;/" "$copy"
  done
}

# Build the checker of a model copy, unless it was built from an identical
# copy, because the compile takes minutes on a loaded host.
build() {
  local name=$1
  local copy="$work/$name.m"
  if [[ -x "$work/$name" && -f "$work/$name.built.m" ]] && cmp -s "$copy" "$work/$name.built.m"; then
    return 0
  fi
  rm -f "$work/$name" "$work/$name.built.m"
  rumur --threads 1 --value-type int16_t --output "$work/$name.c" "$copy" > "$work/$name.gen.log" 2>&1 || return 1
  gcc -std=gnu11 -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread > "$work/$name.gcc.log" 2>&1 \
    || return 1
  cp "$copy" "$work/$name.built.m"
}

# Run a built checker and write its status, states, processor time,
# wall-clock time and load to its result file.
check() {
  local name=$1
  local log="$work/$name.log"
  local start end code=0
  run_load=$(cut -d' ' -f1 /proc/loadavg)
  start=$(date +%s)
  (
    ulimit -t "$cpu_limit"
    TIMEFORMAT='%U %S'
    { time timeout "$wall_limit" stdbuf -oL "$work/$name" > "$log" 2>&1; } 2> "$work/$name.time"
  ) || code=$?
  end=$(date +%s)
  run_seconds=$((end - start))
  run_cpu=$(awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$work/$name.time" 2> /dev/null || true)
  run_states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$log" | tail -1 | tr -dc '0-9' || true)
  if [[ -z $run_states ]]; then
    # stopped early: the last progress count, as a lower bound
    run_states=$(grep -Eo '[0-9]+ states explored' "$log" | tail -1 | tr -dc '0-9' || true)
    [[ -n $run_states ]] && run_states=">$run_states"
  fi
  # 124 is the wall-clock limit, 152 and 137 the processor-time limit
  if [[ $code -eq 124 || $code -eq 152 || $code -eq 137 ]]; then
    run_status=timeout
  elif grep -q "No error found" "$log" && [[ $code -eq 0 ]]; then
    run_status=pass
  elif grep -Eq "error\(s\) found|The following is the error trace" "$log"; then
    run_status=violation
  else
    run_status=unparsed
  fi
  echo "$run_status ${run_states:-?} ${run_cpu:-?} $run_seconds $run_load" > "$work/$name.result"
}

# =============================================================================
# Runs
# =============================================================================

selected=("$@")
status=0

wanted() {
  [[ ${#selected[@]} -eq 0 ]] && return 0
  local s
  for s in "${selected[@]}"; do [[ $s == "$1" ]] && return 0; done
  return 1
}

# Copies of the selected configurations and variants
config_runs=()
variant_runs=()
for entry in "${configurations[@]}"; do
  read -r name model settings <<< "$entry"
  wanted "$name" || continue
  # shellcheck disable=SC2086
  configure "$name" "$model" $settings
  config_runs+=("$name")
done

declare -A expected_of
for entry in "${variants[@]}"; do
  IFS='@' read -r name base edit expected <<< "$entry"
  wanted "$name" || continue
  found=0
  for config in "${configurations[@]}"; do
    read -r cname model settings <<< "$config"
    [[ $cname == "$base" ]] || continue
    # shellcheck disable=SC2086
    configure "$name" "$model" $settings
    found=1
  done
  [[ $found -eq 1 ]] || fail "$name: no configuration $base"
  cp "$work/$name.m" "$work/$name.orig.m"
  sed -i "$edit" "$work/$name.m"
  cmp -s "$work/$name.m" "$work/$name.orig.m" && fail "$name: edit did not apply"
  expected_of[$name]=$expected
  variant_runs+=("$name")
done

# Builds may run side by side
build_jobs=${MODEL_BUILD_JOBS:-2}
for name in "${config_runs[@]}" "${variant_runs[@]}"; do
  build "$name" &
  while (($(jobs -rp | wc -l) >= build_jobs)); do
    wait -n || true
  done
done
wait
for name in "${config_runs[@]}" "${variant_runs[@]}"; do
  if [[ ! -x "$work/$name" ]] || ! cmp -s "$work/$name.m" "$work/$name.built.m"; then
    cat "$work/$name.gen.log" "$work/$name.gcc.log" >&2 2> /dev/null || true
    fail "$name: build failed"
  fi
done

# Checkers may run side by side, each on one thread.
run_jobs=${MODEL_JOBS:-2}
for name in "${config_runs[@]}" "${variant_runs[@]}"; do
  rm -f "$work/$name.result"
  check "$name" &
  while (($(jobs -rp | wc -l) >= run_jobs)); do
    wait -n || true
  done
done
wait

printf '%-30s %-12s %12s %8s %8s %6s\n' "run" "result" "states" "cpu (s)" "wall (s)" "load"

for name in "${config_runs[@]}"; do
  read -r run_status run_states run_cpu run_seconds run_load < "$work/$name.result" \
    || fail "$name: no result"
  printf '%-30s %-12s %12s %8s %8s %6s\n' "$name" "$run_status" "$run_states" "$run_cpu" \
    "$run_seconds" "$run_load"
  if [[ $run_status != pass ]]; then
    status=1
    grep -m1 -A1 "error trace for the error" "$work/$name.log" || true
  fi
done

for name in "${variant_runs[@]}"; do
  read -r run_status run_states run_cpu run_seconds run_load < "$work/$name.result" \
    || fail "$name: no result"
  reason=$(grep -m1 -A2 "error trace for the error" "$work/$name.log" | tail -1 | sed 's/^[[:space:]]*//' || true)
  if [[ $run_status == violation ]] && grep -Eq "${expected_of[$name]}" <<< "$reason"; then
    result=reproduced
  else
    result="not-reproduced($run_status)"
    status=1
  fi
  printf '%-30s %-12s %12s %8s %8s %6s  %s\n' "$name" "$result" "$run_states" "$run_cpu" \
    "$run_seconds" "$run_load" "$reason"
done

exit $status
