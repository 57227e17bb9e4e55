#!/usr/bin/env bash
set -uo pipefail

self=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")

# verilator stand-in inside a copy: a failed build leaves a marker, so it is never taken for a kill.
# The model is compiled without optimization, because a mutant run is short and its build is not.
if [ "${1:-}" = "--verilator" ]; then
  marker=$2
  shift 2
  "$MUT_VERILATOR" -MAKEFLAGS "OPT_FAST=-O0" "$@"
  status=$?
  [ $status -eq 0 ] || touch "$marker"
  exit $status
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
waivers=$root/dv/mutants/waivers.tsv
out=${MUT_OUT:-$root/build/mutants}
limit=${MUT_TIMEOUT:-3600}
base_limit=${MUT_BASE_TIMEOUT:-}
jobs=${MUT_JOBS:-1}
base_passed=""
build_map=${MUT_BUILD_MAP:-}
joined_only=0
ids=()

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$(realpath "$2"); shift 2 ;;
    --waivers) waivers=$(realpath "$2"); shift 2 ;;
    --timeout) limit=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --base-passed) base_passed=$2; shift 2 ;;
    --build-map) build_map=$2; shift 2 ;;
    --joined) joined_only=1; shift ;;
    -h|--help)
      echo "usage: $0 [--table FILE] [--waivers FILE] [--timeout SECONDS] [--jobs N] [--base-passed TARGETS] [--build-map MAP] [--joined] [ID ...]"
      exit 0 ;;
    -*) echo "run: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done

base_limit=${base_limit:-$limit}
[ -f "$table" ] || { echo "run: no mutant table at $table" >&2; exit 1; }
MUT_VERILATOR=$(command -v "${VERILATOR:-verilator}") || { echo "run: verilator is missing" >&2; exit 1; }
export MUT_VERILATOR
mkdir -p "$out"

# With ccache (Debian package ccache), the rows of one testbench share the objects of the model
# files that a mutation leaves unchanged. Paths below $out are hashed relative to each copy.
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out \
    CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  echo "mutants: compiler cache in $CCACHE_DIR"
else
  echo "mutants: ccache is not installed, every row compiles its whole model"
fi

# copies, baselines and programs are shared, so a second runner must wait for the first
exec 9> "$out/.lock"
flock -n 9 || { echo "run: another runner is active in $out" >&2; exit 1; }

# rows to run
selected=$(awk -F '\t' -v joined="$joined_only" -v ids=" ${ids[*]-} " '
  /^#/ || $1 == "id" || NF == 0 { next }
  NF != 9 { print "run: malformed table row: " $0 > "/dev/stderr"; bad = 1; next }
  ids != "  " && index(ids, " " $1 " ") == 0 { next }
  joined && $9 != "yes" { next }
  { print }
  END { exit bad }' "$table") || exit 1
for id in "${ids[@]}"; do
  grep -q "^$id"$'\t' <<<"$selected" || { echo "run: row $id is not in $table" >&2; exit 1; }
done
if [ -z "$selected" ]; then
  echo "mutants: no rows selected (joined only: $joined_only), nothing was run"
  exit 0
fi

# waived rows, at most two
waived_count=0
if [ -f "$waivers" ]; then
  waived_count=$(awk -F '\t' '!/^#/ && $2 == "waived"' "$waivers" | wc -l)
fi
if [ "$waived_count" -gt 2 ]; then
  echo "run: $waived_count rows are waived in $waivers, at most two are allowed" >&2
  exit 1
fi

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# the build folder of a target's testbench, from the map "target=folder ..." under build/
build_folder() {
  local entry
  for entry in $build_map; do
    [ "${entry%%=*}" = "$1" ] && { echo "${entry#*=}"; return; }
  done
}

# A row starts from the baseline's build of its testbench, so that only the model is compiled
# again and the runtime library is not. Timestamps are kept, and the mutated file is newer.
seed_build() {
  local dir=$1 target=$2 folder from
  folder=$(build_folder "$target")
  [ -n "$folder" ] || return 0
  if [[ " $base_passed " == *" $target "* ]]; then
    from=$root/build/$folder
  else
    from=$out/base/$target/build/$folder
  fi
  [ -d "$from" ] || return 0
  mkdir -p "$dir/build/$(dirname "$folder")"
  cp -a "$from" "$dir/build/$folder"
}

# prints the exit status of the target; its output goes to $2/run.log and the
# processor seconds of the target and its children to $2/cpu. A copy compiles the model file
# by file, not in the groups of the tree, so that the compiler cache serves every file that
# the mutation leaves unchanged.
run_target() {
  local dir=$1 target=$2 seconds=$3
  rm -f "$dir/.build-failed"
  (
    cd "$dir" && timeout -k 30 "$seconds" make --no-print-directory "$target" BUILD=build \
      VERILATOR="$self --verilator $dir/.build-failed" UNIT_VFLAGS= \
      PROGS_OUT="$out/progs" SPIKE_VENV="$out/venv" < /dev/null > "$dir/run.log" 2>&1
    status=$?
    # times must run in this shell, not in a pipeline, to see the children
    times > "$dir/times"
    awk 'NR == 2 {
      total = 0
      for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); total += t[1] * 60 + t[2] }
      printf "%d\n", total + 0.5 }' "$dir/times" > "$dir/cpu"
    exit $status
  )
  echo $?
}

# the cycle watchdog first, then the last verdict line of the testbench
failure() {
  local own
  own=$(grep -v -e "^$self" -e '^make' -e '^mkdir' -e '^ *top ' "$1")
  grep -m 1 -i 'watchdog' <<<"$own" \
    || grep -E '^(FAIL|ERROR)' <<<"$own" | tail -n 1 | grep . \
    || grep -m 1 -E '%(Fatal|Error)' <<<"$own" \
    || tail -n 1 "$1"
}

# every target must pass on an unmutated copy first, otherwise a failure proves nothing
declare -A base_ok
base_cpu=0
run_start=$(date +%s)
running=0
for target in $(cut -f 8 <<<"$selected" | sort -u); do
  # a target that make has just passed in the tree needs no copy of its own
  if [[ " $base_passed " == *" $target "* ]]; then
    mkdir -p "$out/base/$target"
    echo 0 > "$out/base/$target/status"
    echo 0 > "$out/base/$target/cpu"
    echo "base    $target passed in the tree before this run"
    continue
  fi
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$(( running - 1 ))
  fi
  (
    dir=$out/base/$target
    copy_tree "$dir"
    start=$(date +%s)
    status=$(run_target "$dir" "$target" "$base_limit")
    echo "$status" > "$dir/status"
    if [ "$status" -eq 0 ]; then
      echo "base    $target passed in $(( $(date +%s) - start )) s, $(cat "$dir/cpu") s processor time"
    else
      echo "base    $target failed with status $status, see $dir/run.log"
    fi
  ) &
  running=$(( running + 1 ))
done
wait
for target in $(cut -f 8 <<<"$selected" | sort -u); do
  dir=$out/base/$target
  [ "$(cat "$dir/status" 2>/dev/null)" = 0 ] && base_ok[$target]=1
  base_cpu=$(( base_cpu + $(cat "$dir/cpu" 2>/dev/null || echo 0) ))
done

results=$(mktemp "$out/results.XXXXXX")
rows=$(mktemp -d "$out/rows.XXXXXX")

# one row: copy, mutate, run; the result line goes to $rows/<id>
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 class=$5 old=$6 new=$7 target=$8
  local dir=$out/$id start detail="" result at status waiver seconds cpu="-"
  start=$(date +%s)

  if [ -z "${base_ok[$target]:-}" ]; then
    result=unchecked
    detail="$target fails without the mutant"
  else
    copy_tree "$dir"
    seed_build "$dir" "$target"
    at=$(LINE="$line" OLD="$old" NEW="$new" awk '
      function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
      { text[NR] = $0 }
      trim($0) == ENVIRON["OLD"] {
        distance = NR - ENVIRON["LINE"]; if (distance < 0) distance = -distance
        if (best == "" || distance < nearest) { best = NR; nearest = distance }
      }
      END {
        if (best == "") exit 3
        for (i = 1; i <= NR; i++) {
          if (i != best) { print text[i] > FILENAME ".new"; continue }
          match(text[i], /^[ \t]*/)
          print substr(text[i], 1, RLENGTH) ENVIRON["NEW"] > FILENAME ".new"
        }
        print best
      }' "$dir/$file")
    if [ -z "$at" ]; then
      result=gone
      detail="old text not found in $file"
    else
      mv "$dir/$file.new" "$dir/$file"
      [ "$at" = "$line" ] || detail="line moved to $at; "
      if cmp -s "$root/$file" "$dir/$file"; then
        result=unchanged
        detail="${detail}the copy equals the original"
      else
        status=$(run_target "$dir" "$target" "$limit")
        cpu=$(cat "$dir/cpu" 2>/dev/null || echo -)
        if [ "$status" -eq 0 ]; then
          result=survived
        elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
          result=timeout
          detail="${detail}wall-clock limit of $limit s"
        elif [ -e "$dir/.build-failed" ]; then
          result=invalid
          detail="${detail}$(grep -m 1 '%Error' "$dir/run.log" || echo 'build failed')"
        else
          result=killed
          detail="${detail}$(failure "$dir/run.log")"
        fi
      fi
    fi
  fi

  if [ "$result" = survived ] && [ -f "$waivers" ]; then
    waiver=$(awk -F '\t' -v id="$id" '!/^#/ && $1 == id && ($2 == "equivalent" || $2 == "waived") {
      print $2 "\t" $3; exit }' "$waivers")
    if [ -n "$waiver" ]; then
      result=${waiver%%$'\t'*}
      detail="${detail}${waiver#*$'\t'}"
    fi
  fi

  # the copy and its build are large; only the log of the row is kept
  if [ -d "$dir" ]; then
    find "$dir" -mindepth 1 -maxdepth 1 ! -name run.log -exec rm -rf {} +
  fi

  seconds=$(( $(date +%s) - start ))
  printf '%-4s %-9s %-16s %-10s %5s s %5s s cpu  %s\n' "$id" "$class" "$target" "$result" "$seconds" \
    "$cpu" "${detail:0:90}"
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$target" "$result" "$seconds" "$cpu" \
    "${detail//$'\t'/ }" > "$rows/$id"
}

# rows run in parallel up to --jobs; each copy has its own build folder
running=0
while IFS=$'\t' read -r id unit file line class old new target joined; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$(( running - 1 ))
  fi
  run_row "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$target" &
  running=$(( running + 1 ))
done <<<"$selected"
wait

failed=0
while IFS=$'\t' read -r id rest; do
  if [ ! -f "$rows/$id" ]; then
    printf '%s\t-\t-\tlost\t0\t-\tno result was written\n' "$id" >> "$results"
    failed=1
    continue
  fi
  cat "$rows/$id" >> "$results"
  case $(cut -f 4 "$rows/$id") in
    killed|equivalent|waived) ;;
    *) failed=1 ;;
  esac
done <<<"$selected"
rm -rf "$rows"

cut -f 4 "$results" | sort | uniq -c | sed 's/^ */mutants: /'
row_cpu=$(awk -F '\t' '$6 ~ /^[0-9]+$/ { total += $6 } END { print total + 0 }' "$results")
echo "mutants: $(( $(date +%s) - run_start )) s wall clock with $jobs jobs, processor time $base_cpu s in baselines and $row_cpu s in rows"

# merge with earlier results of rows not run this time
{
  printf 'id\tunit\ttest\tresult\tseconds\tcpu\tdetail\n'
  {
    if [ -f "$out/results.tsv" ]; then
      awk -F '\t' 'NR == FNR { fresh[$1] = 1; next } FNR > 1 && !($1 in fresh)' \
        "$results" "$out/results.tsv"
    fi
    cat "$results"
  } | sort -t $'\t' -k 1,1 -s
} > "$results.all"
mv "$results.all" "$out/results.tsv"
rm -f "$results"

exit $failed
