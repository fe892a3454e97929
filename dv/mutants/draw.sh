#!/usr/bin/env bash
# Draw one-line RTL faults for some units and append them to the mutant table.
# Usage: dv/mutants/draw.sh COUNT UNIT... with UNIT one of l1 xbar l2 mem ctrl det
set -euo pipefail
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
count=$1
shift

# A fixed stream per name, so that every draw can be repeated
command -v openssl >/dev/null || { echo "draw.sh needs openssl"; exit 1; }
stream() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:rizhao-scc mutants $1" \
    </dev/zero 2>/dev/null
}

# Lines in always blocks and assigns, outside the assertions, as
# file, line, class and text. Control lines hold a condition, a comparison or
# a write to state, enables and selects. The rest are datapath.
candidates() {
  awk -v file="$1" '
    /^`ifndef SYNTHESIS/ { skip = 1 }
    /^`endif/ { skip = 0; next }
    skip || /^[ \t]*\/\// || /^[ \t]*$/ { next }
    /^[ \t]*function/ { infunc = 1 }
    /^[ \t]*endfunction/ { infunc = 0; next }
    infunc { next }
    /^[ \t]*always/ {
      match($0, /^[ \t]*/); stop = substr($0, 1, RLENGTH) "end"
      inblock = ($0 ~ /begin[ \t]*$/) ? 2 : 1
      next
    }
    /^[ \t]*assign[ \t]/ { inblock = 1 }
    inblock {
      text = $0; sub(/^[ \t]+/, "", text)
      if (inblock == 2 && index($0, stop) == 1 && $0 !~ /else/) { inblock = 0; next }
      if (inblock == 1 && $0 ~ /;[ \t]*$/) inblock = 0
      class = "datapath"
      if (text ~ /(^|[^a-z_])(if|case|for)[ (]|\?|==|!=|&&|\|\||[ (]!|[^-] [<>]=? [^=]/ ||
          text ~ /(valid|ready|busy|eligible|count|ptr|state|credit|grant|load|push|pop|advance|enable|done|retry|commit|free|full|hit|match|pending)[a-z_]*(\[[^]]*\])* *<?= /)
        class = "control"
      print file "\t" FNR "\t" class "\t" text
    }
  ' "$1"
}

# The fixed operator list, applied to the first place each one fits
mutate() {
  OPERATOR="$1" perl -ne '
    chomp; my $s = $_; my $o = $ENV{OPERATOR};
    if ($o eq "eq_to_ne") { $s =~ s/==/!=/ }
    elsif ($o eq "ne_to_eq") { $s =~ s/!=/==/ }
    elsif ($o eq "and_to_or") { $s =~ s/&&/||/ }
    elsif ($o eq "or_to_and") { $s =~ s/\|\|/&&/ }
    elsif ($o eq "plus_to_minus") { $s =~ s/ \+ / - / }
    elsif ($o eq "minus_to_plus") { $s =~ s/ - / + / }
    elsif ($o eq "bitwise_swap") { $s =~ s/ & / | / or $s =~ s/ \| / & / }
    elsif ($o eq "drop_negation") { $s =~ s/(?<![!=<>])[!~](?!=)// }
    elsif ($o eq "const_swap") { $s =~ s/(1\x27b|(?<![\w.])\x27)([01])/$1 . (1 - $2)/e }
    elsif ($o eq "off_by_one") {
      $s =~ s/ < / <= / or $s =~ s/ > / >= / or $s =~ s/ >= / > / or $s =~ s/ - 1(?![\w\x27])/ - 2/ }
    elsif ($o eq "drop_term") { $s =~ s/ (&&|\|\||&|\|) [!~]?[\w.\[\]\x27]+(?=[ );,])// }
    elsif ($o eq "invert_condition") {
      if ($s =~ /\bif \(/) {
        my $start = $+[0]; my $depth = 1; my $i = $start;
        for (; $i < length($s) && $depth; $i++) {
          $depth++ if substr($s, $i, 1) eq "("; $depth-- if substr($s, $i, 1) eq ")";
        }
        substr($s, $i - 1, 0) = ")"; substr($s, $start, 0) = "!(";
      } elsif ($s =~ / \? /) {
        my $end = $-[0]; my $i = $end;
        if (substr($s, $i - 1, 1) eq ")") {
          my $depth = 0;
          for ($i--; $i >= 0; $i--) {
            $depth++ if substr($s, $i, 1) eq ")"; $depth-- if substr($s, $i, 1) eq "(";
            last if $depth == 0;
          }
        }
        $i-- while $i > 0 && substr($s, $i - 1, 1) =~ /[\w.\x27\[\]!~]/;
        substr($s, $end, 0) = ")"; substr($s, $i, 0) = "!(";
      }
    }
    print "$s\n";
  ' <<< "$2"
}

operators=(eq_to_ne ne_to_eq and_to_or or_to_and plus_to_minus minus_to_plus bitwise_swap
  drop_negation const_swap off_by_one drop_term invert_condition)

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs, each applied to a copy of the tree by run.sh, never to the product\n' > "$table"
  printf 'id\tunit\tfile\tline\told\tnew\toperator\ttest\toutcome\n' >> "$table"
fi
next_id() {
  awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table"
}
next=$(next_id)
pool=$(mktemp)
trap 'rm -f "$pool"' EXIT

for unit in "$@"; do
  unit=${unit#rtl/}
  for file in rtl/"$unit"/*.sv; do candidates "$file"; done |
    awk -F'\t' -v table="$table" '
      BEGIN { while ((getline row < table) > 0) { split(row, f, "\t"); seen[f[3] ":" f[4]] = 1 } }
      !seen[$1 ":" $2]' > "$pool"

  for class in control datapath; do
    want=$((count / 2))
    [ "$class" = datapath ] || want=$(((count + 1) / 2))
    awk -F'\t' -v class="$class" '$3 == class' "$pool" |
      shuf --random-source=<(stream "$unit $class") |
      while IFS=$'\t' read -r file line _ old && [ "$want" -gt 0 ]; do
        choice=""
        for op in $(printf '%s\n' "${operators[@]}" | shuf --random-source=<(stream "$file $line")); do
          new=$(mutate "$op" "$old")
          if [ "$new" != "$old" ]; then choice=$op; break; fi
        done
        [ -n "$choice" ] || continue
        printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\ttest-%s\tnot run\n' \
          "$next" "$unit" "$file" "$line" "$old" "$new" "$choice" "$unit" >> "$table"
        echo "M$(printf %03d "$next") $file:$line $choice"
        next=$((next + 1))
        want=$((want - 1))
      done || true
    next=$(next_id)
  done
done
