#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and their faults
# ============================================================================
#
# Usage: dv/mutants/draw.sh FILE... COUNT SEED >> dv/mutants/mutants.tsv
#
# Candidates are logic lines (assignments and conditions) outside comments,
# declarations, assertion macros and `ifndef SYNTHESIS blocks that name at
# least one signal (a lower-case name longer than two characters, so not only
# parameters, constants and loop indices). Each takes the first operator of
# the fixed list below that applies to it. A line is
# control logic when it is a condition or a select, or assigns a state, valid,
# enable, request, grant or flag signal that is not a counter, and data logic
# otherwise. Half of the draw (rounded up) comes from control lines. Lines
# already in the table are not drawn again, and ids continue after the
# highest one in the table.

set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 FILE... COUNT SEED" >&2
  exit 2
fi
args=("$@")
seed=${args[-1]}
count=${args[-2]}
files=("${args[@]:0:$#-2}")
table=$(dirname "$0")/mutants.tsv

# Same bytes for the same seed on every machine
seeded_stream() {
  openssl enc -aes-256-ctr -pass "pass:$seed" -nosalt </dev/zero 2>/dev/null
}

# ============================================================================
# Candidates: file, line, class, old text, new text
# ============================================================================

candidates() {
  awk '
  function skip_op(s, i, op,    p, n, n2) {
    p = (i > 1) ? substr(s, i - 1, 1) : " "
    n = substr(s, i + length(op), 1)
    n2 = substr(s, i + length(op), 2)
    if (op == "==") return p ~ /[=!<>]/ || n == "="
    if (op == "!=") return n == "="
    if (op == "&&" || op == "||") return 0
    if (op == "<=" || op == ">=") return p == substr(op, 1, 1) || n == "="
    if (op == "<") return p == "<" || n ~ /[<=]/
    if (op == ">") return p ~ /[->=]/ || n ~ /[>=]/
    if (op == "&") return p == "&" || n ~ /[&=]/
    if (op == "|") return p == "|" || n ~ /[|=]/ || n2 == "->"
    if (op == "+") return p == "+" || n ~ /[+:=]/ || depth > 0
    if (op == "-") return p == "-" || n ~ /[-:>=]/ || depth > 0 || p !~ /[]A-Za-z0-9_) ]/
    if (op == "!") return n == "="
    if (op == "1'"'"'b1" || op == "1'"'"'b0") return p ~ /[0-9]/
    if (op == "'"'"'1" || op == "'"'"'0") return p ~ /[A-Za-z0-9_]/ || n ~ /[A-Za-z0-9_]/
    return 0
  }

  # First position at or after from where op stands as itself, outside strings
  function find_op(s, op, from,    i, c, instr) {
    depth = 0
    instr = 0
    for (i = 1; i <= length(s); i++) {
      c = substr(s, i, 1)
      if (c == "\"") instr = !instr
      if (instr) continue
      if (c == "[") depth++
      if (c == "]") depth--
      if (i >= from && substr(s, i, length(op)) == op && !skip_op(s, i, op)) return i
    }
    return 0
  }

  function mutate(s, from,    k, i) {
    for (k = 1; k <= nops; k++) {
      i = find_op(s, from_op[k], from)
      if (i) return substr(s, 1, i - 1) to_op[k] substr(s, i + length(from_op[k]))
    }
    return ""
  }

  BEGIN {
    nops = split("== != && || <= >= < > & | + - ! ~ 1'"'"'b1 1'"'"'b0 '"'"'1 '"'"'0", from_op, " ")
    split("!= == || && < > <= >= | & - + _ _ 1'"'"'b0 1'"'"'b1 '"'"'0 '"'"'1", to_op, " ")
    for (k = 1; k <= nops; k++) if (to_op[k] == "_") to_op[k] = ""
    declaration = "^(module|endmodule|import|input|output|inout|parameter|localparam|typedef|" \
                  "logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|" \
                  "for|generate|endgenerate|initial|always_ff|always_comb|always_latch|end|" \
                  "begin|default|unique|priority|`|[.])"
    keyword = "^(if|else|begin|end|return|int|unsigned|signed|assign|unique|priority|case|logic|bit)$"
    control = "(state|valid|_en|en_|enable|busy|grant|accept|hold|freeze|fallback|flag|" \
              "stuck|chatter|idle|demand|avail|wake|req|bypass|urgent|latch|off|hit)"
  }

  FNR == 1 { in_comment = 0; skip_depth = 0; macro_depth = 0 }

  {
    line = $0
    if (in_comment) {
      if (index(line, "*/") == 0) next
      line = substr(line, index(line, "*/") + 2)
      in_comment = 0
    }
    while (match(line, /\/\*/)) {
      rest = substr(line, RSTART + 2)
      if (index(rest, "*/") == 0) { line = substr(line, 1, RSTART - 1); in_comment = 1; break }
      line = substr(line, 1, RSTART - 1) " " substr(rest, index(rest, "*/") + 2)
    }
    sub(/\/\/.*/, "", line)
    code = line
    gsub(/^[ \t]+|[ \t]+$/, "", code)

    if (code ~ /^`ifndef SYNTHESIS/) { skip_depth = 1; next }
    if (skip_depth) {
      if (code ~ /^`if/) skip_depth++
      if (code ~ /^`endif/ || (code ~ /^`else/ && skip_depth == 1)) skip_depth--
      next
    }
    if (macro_depth || code ~ /^`[A-Z]/) {
      opened = gsub(/\(/, "(", code)
      closed = gsub(/\)/, ")", code)
      macro_depth += opened - closed
      next
    }
    if (code == "" || code ~ /\$(display|error|fatal|warning|info)|rst_ni|begin *:/) next

    condition = (code ~ /^(end )?(else if|if|unique if|priority if|unique case|case)[ (]/)
    if (code ~ declaration && !condition) next
    if (code ~ /^[A-Za-z_][A-Za-z0-9_:]* +[A-Za-z_][A-Za-z0-9_]* *(=|;|,)/ && code !~ /^(assign|return|else) /) next

    # Assignment operator position: the first = or <= outside parentheses
    nba = 0
    from = 1
    lhs = ""
    if (!condition) {
      level = 0
      for (i = 1; i <= length(code); i++) {
        c = substr(code, i, 1)
        if (c == "(") level++
        if (c == ")") level--
        if (level) continue
        if (substr(code, i, 2) == "<=" ) { nba = i; from = i + 2; break }
        if (c == "=" && substr(code, i - 1, 1) !~ /[=!<>]/ && substr(code, i + 1, 1) != "=") {
          from = i + 1
          break
        }
      }
      if (from == 1 && code !~ /^return /) next
      lhs = substr(code, 1, from - 1)
    }

    # Lines of parameters, constants and loop indices only are fixed at elaboration
    words = code
    gsub(/\.[A-Za-z_][A-Za-z0-9_]*|[A-Za-z_][A-Za-z0-9_]*'"'"'|[0-9]*'"'"'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+|\$[a-z_]+/, " ", words)
    signal = 0
    while (match(words, /[A-Za-z_][A-Za-z0-9_]*/)) {
      word = substr(words, RSTART, RLENGTH)
      words = substr(words, RSTART + RLENGTH)
      if (word ~ /^[a-z][a-z0-9_]*$/ && length(word) > 2 && word !~ keyword) { signal = 1; break }
    }
    if (!signal) next

    new = mutate(code, from)
    if (new == "") next
    kind = (condition || code ~ /\?/ || (lhs ~ control && lhs !~ /count/)) ? "control" : "data"
    printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, kind, code, new
  }
  ' "${files[@]}"
}

# ============================================================================
# Draw
# ============================================================================

pool=$(mktemp)
trap 'rm -f "$pool"' EXIT

# Drop lines that are already in the table
candidates | awk -F '\t' -v table="$table" '
  BEGIN {
    while ((getline row < table) > 0) {
      if (row ~ /^#/) continue
      split(row, field, "\t")
      taken[field[2] "\t" field[4]] = 1
    }
  }
  !(($1 "\t" $4) in taken)
' > "$pool"

control_count=$(( (count + 1) / 2 ))
control=$(awk -F '\t' '$3 == "control"' "$pool" | shuf --random-source=<(seeded_stream))
data=$(awk -F '\t' '$3 == "data"' "$pool" | shuf --random-source=<(seeded_stream))
drawn=$( { head -n "$control_count" <<<"$control"; head -n "$((count - control_count))" <<<"$data"
           tail -n +"$((control_count + 1))" <<<"$control"
           tail -n +"$((count - control_count + 1))" <<<"$data"; } | awk -v n="$count" 'NF && ++kept <= n')

if [ "$(grep -c . <<<"$drawn")" -lt "$count" ]; then
  echo "draw.sh: only $(grep -c . <<<"$drawn") candidate lines for $count mutants" >&2
  exit 1
fi

last=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' \
  "$table" 2>/dev/null || echo 0)

awk -F '\t' -v last="$last" '
  { printf "M%02d\t%s\t%s\t%s\t%s\ttbd\t%s\n", last + NR, $1, $2, $4, $5, $3 }
' <<<"$drawn"
