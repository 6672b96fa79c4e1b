#!/usr/bin/env bash
# Mutation runs
set -euo pipefail
cd "$(dirname "$0")/.."

table=${MUTANTS_TABLE:-dv/mutants.tsv}
work=${MUTANTS_WORK:-build/mutants}
known=dv/known_issues.txt
notice='# Deliberate test bugs: each row is applied to a copy of the tree under build/mutants/, never to the product'
header=$'id\tfile\tline\tclass\toperator\ttest\told\tnew\twaiver'

# Rows whose mutant renumbers the temporaries of the whole Verilator model, so that no object of its
# testbench is found in the compiler cache. Row 45 drops a case item of the loop program table, which
# shifts the numbers of every function inlined after it. These rows build at -O0 without coverage,
# which costs less than the cached options when everything is compiled again.
rebuild_rows=" 45 "

# Fixed operator list: name, text found, text put in its place
names=(eq-ne ne-eq ge-gt lt-le gt-ge and-or or-and not-drop add-sub sub-add one-zero zero-one band-bor bor-band inv-drop)
finds=('==' '!=' '>=' ' < ' ' > ' '&&' '||' '!' ' + ' ' - ' "1'b1" "1'b0" ' & ' ' | ' '~')
puts=('!=' '==' '>' ' <= ' ' >= ' '||' '&&' '' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' & ' '')

# Print the operators that apply to a line, one name a line
applicable() {
  local line=$1 i
  for i in "${!names[@]}"; do
    if [[ ${names[i]} == not-drop ]]; then
      [[ $line =~ \![^=] ]] && echo "${names[i]}"
    elif [[ $line == *"${finds[i]}"* ]]; then
      echo "${names[i]}"
    fi
  done
  return 0
}

# Apply an operator to the first place it fits in a line
mutate() {
  local line=$1 name=$2 i
  for i in "${!names[@]}"; do
    [[ ${names[i]} == "$name" ]] || continue
    if [[ $name == not-drop ]]; then
      sed -E 's/!([^=])/\1/' <<<"$line"
    else
      printf '%s\n' "${line/"${finds[i]}"/"${puts[i]}"}"
    fi
  done
}

# A line is control logic when it decides: a condition, a select or a handshake
is_control() {
  [[ $1 =~ (if\ \(|\?\ |\&\&|\|\||==|!=|valid|ready|busy|enable|state|rst|done) ]]
}

draw() {
  local unit=$1 count=$2 test=$3 control_count data_count id file number text class op new
  shift 3
  local sources=()
  if (($#)); then
    for file in "$@"; do sources+=("rtl/$unit/$file"); done
  else
    sources=(rtl/"$unit"/*.sv)
  fi
  [[ -f $table ]] || printf '%s\n%s\n' "$notice" "$header" >"$table"
  control_count=$(((count + 1) / 2))
  data_count=$((count - control_count))
  id=$(awk -F'\t' '$1 != "id" && $1 !~ /^#/ { n = $1 + 0; if (n > max) max = n } END { print max + 0 }' "$table")

  # List candidate lines not drawn before, split into control and data
  local candidates
  candidates=$(mktemp)
  for file in "${sources[@]}"; do
    [[ -f $file ]] || { echo "mutants: $file missing"; exit 1; }
    [[ $file == *_checker.sv ]] && continue
    awk -v f="$file" '{ printf "%s\t%d\t%s\n", f, NR, $0 }' "$file"
  done | while IFS=$'\t' read -r file number text; do
    [[ $text =~ ^[[:space:]]*// ]] && continue
    [[ $text =~ ^[[:space:]]*(logic|localparam|parameter|typedef|input|output|import|module|genvar) ]] && continue
    [[ -n $(applicable "$text") ]] || continue
    if awk -F'\t' -v f="$file" -v n="$number" '$2 == f && $3 == n { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    if is_control "$text"; then class=control; else class=data; fi
    printf '%s\t%s\t%s\t%s\n' "$class" "$file" "$number" "$text"
  done >"$candidates"

  echo "mutants: $(grep -c $'^control\t' "$candidates" || true) control and $(grep -c $'^data\t' "$candidates" || true) data lines in ${sources[*]}"
  { grep $'^control\t' "$candidates" | shuf -n "$control_count"
    grep $'^data\t' "$candidates" | shuf -n "$data_count"; } |
  while IFS=$'\t' read -r class file number text; do
    op=$(applicable "$text" | shuf -n 1)
    new=$(mutate "$text" "$op")
    id=$((id + 1))
    printf '%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$number" "$class" "$op" "$test" "$text" "$new" >>"$table"
    echo "mutants: row $id $file:$number ($class, $op)"
  done
  rm -f "$candidates"
}

# Map a line of a file in an older commit to the working tree, or print nothing when it changed
map_line() {
  local commit=$1 file=$2 number=$3
  git diff -U0 "$commit" -- "$file" | awk -v n="$number" '
    BEGIN { offset = 0; gone = 0 }
    /^@@/ {
      split(substr($2, 2), old, ","); split(substr($3, 2), new, ",")
      a = old[1] + 0; b = (2 in old) ? old[2] + 0 : 1; d = (2 in new) ? new[2] + 0 : 1
      if (b == 0) { if (n > a) offset += d; next }
      if (n >= a + b) { offset += d - b; next }
      if (n >= a) gone = 1
      exit
    }
    END { if (!gone) print n + offset }'
}

# Print the line number that holds the drawn text: the drawn number if it still matches, else the
# drawn line followed through the diff from the version it was drawn from, else the nearest line
# with exactly that text, else nothing
# Squeeze runs of blanks and trim, so that realigned text still matches
squash() {
  sed -E 's/[[:space:]]+/ /g; s/^ //; s/ $//' <<<"$1"
}

locate() {
  local id=$1 file=$2 number=$3 old=$4 commit version at
  [[ -f $file ]] || return 0
  if [[ $(sed -n "${number}p" "$file") == "$old" ]]; then
    echo "$number"
    return 0
  fi
  # The row may have been drawn from a tree that was committed with other edits, so also try the
  # few versions of the file before that commit
  commit=$(git log --reverse --format=%H -S "$id"$'\t'"$file"$'\t'"$number"$'\t' -- "$table" 2>/dev/null | head -n 1)
  if [[ -n $commit ]]; then
    for version in $commit $(git log --format=%H -n 4 "$commit^" -- "$file" 2>/dev/null); do
      [[ $(git show "$version:$file" 2>/dev/null | sed -n "${number}p") == "$old" ]] || continue
      at=$(map_line "$version" "$file" "$number")
      if [[ -n $at && $(sed -n "${at}p" "$file") == "$old" ]]; then
        echo "$at"
        return 0
      fi
    done
  fi
  # Compare with runs of blanks squeezed, because the formatter realigns lines
  MUTANT_OLD=$old awk -v n="$number" '
    function squash(text) { gsub(/[ \t]+/, " ", text); sub(/^ /, "", text); sub(/ $/, "", text); return text }
    squash($0) == squash(ENVIRON["MUTANT_OLD"]) {
      d = NR - n; if (d < 0) d = -d
      if (best == "" || d < distance) { best = NR; distance = d }
    }
    END { if (best != "") print best }' "$file"
}

# Apply one row to its own copy of the tree, run its test and leave the outcome in <id>.result
run_row() {
  local id=$1 file=$2 number=$3 class=$4 op=$5 test=$6 old=$7 new=$8 waiver=$9
  local copy=$work/$id log=$work/$id.log result=$work/$id.result at outcome cpu build_options
  rm -rf "$copy" "$result" "$work/$id.cpu" "$work/$id.test.log"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  # Find the drawn line in the tree, since other edits may have moved it
  at=$(locate "$id" "$file" "$number" "$old")
  if [[ -n $at && "$(squash "$(sed -n "${at}p" "$copy/$file" 2>/dev/null)")" != "$(squash "$old")" ]]; then
    echo "mutants: $id $file changed while it was copied, run the row again"
    echo broken >"$result"
    rm -rf "$copy"
    return 0
  fi
  if [[ -z $at ]]; then
    echo "mutants: $id $file:$number line gone since the draw, row must leave the table"
    echo broken >"$result"
    rm -rf "$copy"
    return 0
  fi
  [[ $at == "$number" ]] || echo "mutants: $id $file:$number moved to line $at"
  MUTANT_TEXT=$new awk -v n="$at" 'NR == n { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  echo "mutants: $id $file:$at ($class, $op) against $test"
  # Build with the coverage flags of make test, so that the compiler cache holds every object of the
  # testbench but those of the changed module, and stop the test at its first error line
  build_options=(--coverage)
  [[ $rebuild_rows == *" $id "* ]] && build_options=(--quick)
  (cd "$copy" && python3 scripts/run_tests.py "${build_options[@]}" --stop-at-first-error --exact --jobs 1 \
    --timeout 1800 "$test") </dev/null >"$log" 2>&1 || true
  cpu=$(awk '$1 == "CPU" && $2 == "seconds:" { gsub(",", ""); print $4 + $6 }' "$log")
  echo "${cpu:-0}" >"$work/$id.cpu"

  # Keep the test's own log beside the runner's, since the copy is removed below
  cp "$copy/build/sim/$(testbench_of "$test")/$test.log" "$work/$id.test.log" 2>/dev/null || true

  # Judge by the named test alone
  if grep -q "^FAIL $test (testbench did not build)" "$log"; then
    echo "mutants: $id does not build, row must leave the table ($log)"
    outcome=broken
  elif grep -q "^FAIL $test exit timeout" "$log"; then
    echo "mutants: $id ran into the wall-clock time-out, which is no kill ($log)"
    outcome=survived
  elif grep -q "^FAIL $test exit" "$log"; then
    echo "mutants: $id killed (${cpu:-0} CPU seconds)"
    outcome=killed
  elif grep -q "^PASS $test " "$log"; then
    if [[ -n $waiver ]]; then
      echo "mutants: $id survived, waived: $waiver"
      outcome=waived
    else
      echo "mutants: $id SURVIVED (${cpu:-0} CPU seconds)"
      outcome=survived
    fi
  else
    echo "mutants: $id test $test did not run ($log)"
    outcome=broken
  fi
  echo "$outcome" >"$result"
  rm -rf "$copy"
}

# Print the testbench top of a test
testbench_of() {
  awk -v name="$1" '!/^[[:space:]]*#/ && $1 == name { print $3; exit }' dv/*/tests.txt
}

run() {
  local selected=("$@") limit id file number class op test old new waiver outcome top cost
  local killed=0 survived=0 waived=0 listed=0 broken=0 ids=() reason cpu=0
  local -A rows seen
  local first=() rest=()
  [[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
  limit=${MUTANTS_JOBS:-$(nproc)}
  ((limit >= 1)) || limit=1
  mkdir -p "$work"

  # Share the compiler cache of the tree, because a mutant leaves most of its testbench model unchanged
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  echo "mutants: running $table, $limit at a time"

  # Take the first row of each testbench in a first wave and the others after it, so that the later
  # rows find the unchanged objects of their testbench in the cache even without a make test before
  while IFS=$'\t' read -r id file number class op test old new waiver; do
    [[ $id == id || $id == \#* ]] && continue
    if ((${#selected[@]})) && [[ " ${selected[*]} " != *" $id "* ]]; then
      continue
    fi
    ids+=("$id")
    rows[$id]="$id"$'\t'"$file"$'\t'"$number"$'\t'"$class"$'\t'"$op"$'\t'"$test"$'\t'"$old"$'\t'"$new"$'\t'"$waiver"
    top=$(testbench_of "$test")
    cost=$(awk -v name="build:$top" '$1 == name { print int($2) }' dv/test_seconds.txt)
    if [[ -z $top || -n ${seen[$top]:-} ]]; then
      rest+=("${cost:-0} $id")
    else
      seen[$top]=1
      first+=("${cost:-0} $id")
    fi
  done <"$table"

  # Start the rows of the costliest testbenches first in each wave, so that none is left running alone
  mapfile -t first < <(printf '%s\n' "${first[@]}" | sort -rn -k1,1 | awk 'NF == 2 { print $2 }')
  mapfile -t rest < <(printf '%s\n' "${rest[@]}" | sort -rn -k1,1 | awk 'NF == 2 { print $2 }')

  # Start the rows in the background, at most limit at once, with an empty entry between the waves
  for id in "${first[@]}" "" "${rest[@]}"; do
    if [[ -z $id ]]; then
      wait || true
      continue
    fi
    while (($(jobs -rp | wc -l) >= limit)); do
      wait -n || true
    done
    IFS=$'\t' read -r id file number class op test old new waiver <<<"${rows[$id]}"
    run_row "$id" "$file" "$number" "$class" "$op" "$test" "$old" "$new" "$waiver" </dev/null &
  done
  wait || true

  # Count the outcomes, and a row that left none as not run. A survivor listed in the known issues
  # as mutant_<id> is reported with its reason and does not fail the run, like a listed test.
  for id in "${ids[@]}"; do
    outcome=$(cat "$work/$id.result" 2>/dev/null || echo broken)
    reason=$(awk -v name="mutant_$id" '$1 == name { $1 = ""; sub(/^ /, ""); print }' "$known")
    if [[ $outcome == survived && -n $reason ]]; then
      echo "mutants: $id survived, listed as a known issue: $reason"
      outcome=known
    fi
    cpu=$((cpu + $(cat "$work/$id.cpu" 2>/dev/null || echo 0)))
    case $outcome in
      killed) killed=$((killed + 1)) ;;
      survived) survived=$((survived + 1)) ;;
      waived) waived=$((waived + 1)) ;;
      known) listed=$((listed + 1)) ;;
      *) broken=$((broken + 1)) ;;
    esac
  done

  echo "mutants: $killed killed, $survived survived, $waived waived, $listed survived as listed known issues, $broken not run"
  echo "mutants: $cpu CPU seconds in builds and tests"
  ((${#ids[@]} > 0 && survived == 0 && broken == 0 && waived <= 2))
}

case ${1:-} in
  draw) shift; draw "$@" ;;
  run) shift; run "$@" ;;
  *)
    echo "usage: $0 draw UNIT COUNT TEST [FILE...]   append COUNT rows drawn from rtl/UNIT (or its FILEs) to $table"
    echo "       $0 run [ID...]                      apply each row to a copy of the tree and run its test"
    exit 2
    ;;
esac
