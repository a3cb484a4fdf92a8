#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [-s REV] [-t TARGET] [-b] [-l REGEX] UNIT [COUNT]
# appends COUNT rows for UNIT to the mutant table, by default as many as its quota lacks, half
# control and half data over the whole table; shuf draws the lines and the faults from a fixed
# seed, so a draw is reproducible
# -s keeps the draw to lines added since revision REV, -t to the files of the unit's row for
# TARGET, -b to the lines of the four-block build (faults.py four) and -l to the lines whose
# FILE:TEXT matches the extended regular expression REGEX
set -euo pipefail
cd "$(dirname "$0")/../.."
since=""
only=""
four=0
match=""
while getopts s:t:bl: option; do
  case $option in
    s) since=$OPTARG ;;
    t) only=$OPTARG ;;
    b) four=1 ;;
    l) match=$OPTARG ;;
    *) exit 1 ;;
  esac
done
shift $((OPTIND - 1))
unit=$1
count=${2:-}
units=dv/mutants/units.tsv
table=dv/mutants/mutants.tsv

seeded() { openssl enc -aes-256-ctr -pass "pass:$1" -nosalt </dev/zero 2>/dev/null; }
pick() { shuf -n "$1" --random-source=<(seeded "$2"); }
rows() { grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && $9 !~ /^(no-build|line-gone)/' "$@"; }

quota=$(awk -F'\t' -v u="$unit" '$1 == u { print $2; exit }' "$units")
[ -n "$quota" ] || { echo "unit $unit is not in $units" >&2; exit 1; }
held=$(rows | awk -F'\t' -v u="$unit" '$2 == u' | wc -l)
[ -n "$count" ] || count=$((quota - held))
if [ $((held + count)) -gt "$quota" ]; then
  echo "unit $unit holds $held rows of its $quota" >&2
  exit 1
fi
if [ -n "$only" ] && ! awk -F'\t' -v u="$unit" -v t="$only" '$1 == u && $3 == t { found = 1 }
  END { exit !found }' "$units"; then
  echo "unit $unit has no row for $only in $units" >&2
  exit 1
fi

# file and number of every line added since $since, from the hunk headers of git diff
added() {
  git diff -U0 "$since" -- "$@" | awk '/^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      n = split($3, range, ",")
      first = substr(range[1], 2) + 0
      length_added = n > 1 ? range[2] + 0 : 1
      for (i = 0; i < length_added; i++) print file "\t" first + i
    }'
}

recent() {
  if [ -n "$since" ]; then
    awk -F'\t' 'NR == FNR { keep[$1 ":" $2]; next } ($1 ":" $2) in keep' <(added "$@") -
  else
    cat
  fi
}

four_only() {
  if [ "$four" = 1 ]; then
    awk -F'\t' 'NR == FNR { keep[$1 ":" $2]; next } ($1 ":" $2) in keep' \
      <(python3 dv/mutants/faults.py four "$@") -
  else
    cat
  fi
}

# eligible lines not yet in the table, by number or by text, each with the target that catches
# faults in its file
candidates=$(awk -F'\t' -v u="$unit" -v t="$only" '$1 == u && (t == "" || $3 == t) {
    print $3 "\t" $5
  }' "$units" |
  while IFS=$'\t' read -r target files; do
    python3 dv/mutants/faults.py lines $files | recent $files | four_only $files |
      sed "s|\$|\t$target|"
  done | PATTERN=$match awk -F'\t' 'NR == FNR { seen[$3 ":" $4]; seen[$3 ":" $5]; next }
    !(($1 ":" $2) in seen) && !(($1 ":" $4) in seen) && ($1 ":" $4) ~ ENVIRON["PATTERN"]' \
    <(grep -v '^#' "$table") -)

# control rows are kept at half of the table, rounded up
total=$(rows | wc -l)
control=$(rows | awk -F'\t' '$7 == "control"' | wc -l)
want=$(((total + count + 1) / 2 - control))
want=$((want < 0 ? 0 : want > count ? count : want))

for class in control data; do
  need=$([ "$class" = control ] && echo "$want" || echo $((count - want)))
  have=$(awk -F'\t' -v c="$class" '$3 == c' <<<"$candidates" | wc -l)
  if [ "$have" -lt "$need" ]; then
    echo "unit $unit has $have eligible $class lines, $need wanted" >&2
    exit 1
  fi
done

next=$(($(grep -v '^#' "$table" | awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n }
  END { print max + 0 }') + 1))
seed="smg-mutants-$unit-$total"
{
  awk -F'\t' '$3 == "control"' <<<"$candidates" | pick "$want" "$seed-control"
  awk -F'\t' '$3 == "data"' <<<"$candidates" | pick $((count - want)) "$seed-data"
} | while IFS=$'\t' read -r file line class text target; do
  id=$(printf 'm%02d' "$next")
  variants=$(python3 dv/mutants/faults.py variants "$text")
  op=$(cut -f1 <<<"$variants" | sort -u | pick 1 "$seed-$id-operator")
  new=$(awk -F'\t' -v op="$op" '$1 == op { print $2 }' <<<"$variants" |
    pick 1 "$seed-$id-variant")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" "$text" "$new" \
    "$class" "$target" >>"$table"
  echo "$id $file:$line $class ($op)"
  next=$((next + 1))
done
