#!/usr/bin/env bash
# Draws one-line RTL faults with shuf and appends them to the mutant table.
# usage: draw_mutants.sh TABLE COUNT UNIT:TEST [UNIT:TEST ...]
# UNIT is a folder of rtl/ (every file in it) or a folder and a file pattern such as mem/acf_mem_ring*
# With DRAW_SINCE=<commit> only lines added or changed since that commit are candidates.
set -euo pipefail

table=$1
count=$2
shift 2

# Fixed operator list: pattern@@replacement (sed extended syntax, first match on the line)
operators=(
  '==@@!='
  '!=@@=='
  '&&@@||'
  '\|\|@@\&\&'
  ' < @@ <= '
  ' > @@ >= '
  ' >= @@ > '
  " \\+ 1([^'0-9]|\$)@@ + 2\\1"
  " - 1([^'0-9]|\$)@@ - 2\\1"
  ' \+ @@ - '
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  ' \^ @@ \& '
  ' \& @@ | '
  '!\(@@('
  '~@@'
)
control_words='valid|ready|state|pending|count|live|hold|first|last|full|empty|abort|commit|tag|status|busy|done|gnt|req|open|close|owner|bound|stall|flip|release|admit'

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for pair in "$@"; do
  source=${pair%%:*}
  test=${pair#*:}
  unit=${source%%/*}
  if [[ $source == */* ]]; then
    files=(rtl/$source.sv)
  else
    files=(rtl/"$unit"/*.sv)
  fi
  for file in "${files[@]}"; do
    changed='.'
    if [ -n "${DRAW_SINCE:-}" ]; then
      changed=$(git diff -U0 "$DRAW_SINCE" -- "$file" | awk '/^@@/ {
          split($3, range, ","); first = substr(range[1], 2) + 0; lines = (range[2] == "") ? 1 : range[2] + 0
          for (n = first; n < first + lines; n++) printf "^%d:|", n }' | sed 's/|$//')
      [ -n "$changed" ] || continue
    fi
    # Loop headers are skipped. A moved generate bound adds an instance past the end of a range, which
    # lint rejects, and a moved procedural bound only writes past the end of an array, which no port sees.
    # A file with no candidate line is not an error, so an empty grep must not end the script
    grep -n . "$file" | { grep -E -- "$changed" || true; } |
      { grep -v -E '^[0-9]+:\s*(//|import|localparam|parameter|typedef|logic|input|output|module|endmodule|`|for \()' || true; } |
      while IFS= read -r numbered; do
        line=${numbered%%:*}
        text=${numbered#*:}
        for op in "${operators[@]}"; do
          pattern=${op%%@@*}
          if printf '%s\n' "$text" | grep -q -E -- "$pattern"; then
            kind=data
            # A control word counts at the start of a name or after an underscore, so stage is not tag
            if printf '%s\n' "$text" | grep -q -i -E "(^|[^a-z0-9])($control_words)"; then kind=control; fi
            printf '%s\t%s\t%s\t%s\t%s\n' "$kind" "$unit" "$test" "$file" "$line"
            break
          fi
        done
      done
  done
done > "$candidates"

half=$((count / 2))
for need in "control $half" "data $((count - half))"; do
  read -r kind number <<< "$need"
  found=$(grep -c -P "^$kind\t" "$candidates" || true)
  if [ "$found" -lt "$number" ]; then
    echo "draw_mutants.sh: $number $kind lines asked for, the units have $found" >&2
    exit 1
  fi
done

draw() {
  grep -P "^$1\t" "$candidates" | shuf -n "$2"
}

# Ids are never reused, so the next one follows the highest in the table, including rows that left it
next_id=$(($(awk -F'\t' '/^M[0-9]/ {id = substr($1, 2) + 0; if (id > top) top = id} END {print top + 0}' "$table" 2>/dev/null || echo 0) + 1))
{ draw control "$half"; draw data "$((count - half))"; } | while IFS=$'\t' read -r kind unit test file line; do
  old=$(sed -n "${line}p" "$file")
  applicable=()
  for op in "${operators[@]}"; do
    pattern=${op%%@@*}
    if printf '%s\n' "$old" | grep -q -E -- "$pattern"; then applicable+=("$op"); fi
  done
  op=$(printf '%s\n' "${applicable[@]}" | shuf -n 1)
  pattern=${op%%@@*}
  replacement=${op#*@@}
  new=$(printf '%s\n' "$old" | sed -E "s/$pattern/$replacement/")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" "$line" "$test" "$old" "$new"
  next_id=$((next_id + 1))
done >> "$table"
