#!/usr/bin/env bash
# Draws one-line faults for a unit and appends them to dv/mutants/mutants.tsv.
# Usage: [MATCH=REGEX] draw.sh UNIT COUNT TEST FILE...
# Lines are drawn with shuf from a fixed random source, half from control
# lines and half from the others; each gets the first operator of the fixed
# list in apply.py that changes it. MATCH keeps only the lines it matches,
# to aim a draw at one function of a file.
set -euo pipefail
unit=$1; count=$2; test=$3; shift 3
table=dv/mutants/mutants.tsv
seed="bojnice-mutants-$unit"
control_words='(if \(|case|valid|ready|state|gnt|req|busy|done|full|empty)'

candidates() {
  grep -nH -E '(==|!=|&&|\|\||[^<]< |[^-=]> |\+ 1|- 1|1.b[01]|= !|\(!)' "$@" |
    grep -v -E '^[^:]+:[0-9]+:\s*(//|`|import|localparam|parameter|input|output|logic|typedef|module|end|for )' |
    grep -v -E 'BJ_ASSERT|BJ_COVER|\$display|\$error' || true
}

all=$(candidates "$@")
[ -z "${MATCH:-}" ] || all=$(grep -i -E "$MATCH" <<< "$all" || true)
half=$(( (count + 1) / 2 ))
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"

{
  grep -E "$control_words" <<< "$all" | shuf -n "$half" --random-source=<(yes "$seed-control") | sed 's/^/control:/'
  grep -v -E "$control_words" <<< "$all" | shuf -n "$((count - half))" --random-source=<(yes "$seed-data") | sed 's/^/data:/'
} | python3 dv/mutants/apply.py "$unit" "$test" "$table"
