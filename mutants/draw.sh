#!/usr/bin/env bash
# Draws mutant lines from the RTL units into mutants/mutants.tsv (usage: draw.sh [COUNT])
#
# Candidates are lines of synthesizable logic holding an operator of the list
# in first_op. shuf orders them from a fixed random stream, and the walk takes
# at most UNIT_CAP lines a unit and half of COUNT a class. Rows already in the
# table stay, so a later draw only adds rows. The test column is left as "-"
# and is filled in by hand.
set -euo pipefail

cd "$(dirname "$0")/.."
table=mutants/mutants.tsv
count=${1:-30}
unit_cap=${UNIT_CAP:-3}
stream_key=cuyuni-ws-mutants

# UNITS names the files of a later draw that adds rows for new units only
units=()
for file in ${UNITS:-rtl/cws_*.sv}; do
  case $file in
    rtl/cws_pkg.sv | rtl/cws_top.sv) ;;
    *) units+=("$file") ;;
  esac
done

# Candidates as "file<TAB>line<TAB>old<TAB>new<TAB>class"
candidates() {
  awk '
    BEGIN {
      split("if else begin end assign always_comb always_ff posedge case unique priority default return inside", list, " ")
      for (k in list) keyword[list[k]] = 1
    }
    FNR == 1 { in_ports = 0; pp_depth = 0; last_code = "" }
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

    # First operator of the fixed list, from the left. Sets op_at, op_len, op_new.
    function first_op(s,    i, n, c, two, three, depth, assigned, next_char, prev_char) {
      n = length(s); depth = 0; assigned = 0
      for (i = 1; i <= n; i++) {
        c = substr(s, i, 1); two = substr(s, i, 2); three = substr(s, i, 3)
        next_char = substr(s, i + 1, 1); prev_char = (i > 1) ? substr(s, i - 1, 1) : " "
        if (two == "//" || c == "\"") return 0
        if (c == "(" || c == "[" || c == "{") { depth++; continue }
        if (c == ")" || c == "]" || c == "}") { depth--; continue }
        if (three == "<<<" || three == ">>>" || three == "===" || three == "!==") { i += 2; continue }
        if (two == "<<" || two == ">>" || two == "->" || two == "=>") { i += 1; continue }
        if (two == "==") { op_at = i; op_len = 2; op_new = "!="; return 1 }
        if (two == "!=") { op_at = i; op_len = 2; op_new = "=="; return 1 }
        if (two == "&&") { op_at = i; op_len = 2; op_new = "||"; return 1 }
        if (two == "||") { op_at = i; op_len = 2; op_new = "&&"; return 1 }
        # A nonblocking assignment is the first <= outside brackets
        if (two == "<=") {
          if (depth == 0 && !assigned) { assigned = 1; i += 1; continue }
          op_at = i; op_len = 2; op_new = "<"; return 1
        }
        if (two == ">=") { op_at = i; op_len = 2; op_new = ">"; return 1 }
        if (c == "=") { if (depth == 0) assigned = 1; continue }
        if (c == "<") { op_at = i; op_len = 1; op_new = "<="; return 1 }
        if (c == ">") { op_at = i; op_len = 1; op_new = ">="; return 1 }
        if ((three == "+ 1" || three == "- 1") && substr(s, i + 3) !~ /^[0-9A-Za-z_.]/ &&
            substr(s, i + 3) !~ /^ *:/) {
          op_at = i; op_len = 3; op_new = (c == "+") ? "- 1" : "+ 1"; return 1
        }
        if ((substr(s, i, 4) == "1'"'"'b1" || substr(s, i, 4) == "1'"'"'b0") &&
            prev_char !~ /[0-9]/ && substr(s, i + 4, 1) !~ /[01xXzZ_]/) {
          op_at = i; op_len = 4; op_new = (substr(s, i + 3, 1) == "1") ? "1'"'"'b0" : "1'"'"'b1"
          return 1
        }
        if (c == "!") { op_at = i; op_len = 1; op_new = ""; return 1 }
        if (c == "~" && next_char !~ /[&|^]/) { op_at = i; op_len = 1; op_new = ""; return 1 }
        if ((c == "&" || c == "|") && prev_char == " " && next_char == " ") {
          op_at = i; op_len = 1; op_new = (c == "&") ? "|" : "&"; return 1
        }
      }
      return 0
    }

    # The class follows the signal that the statement assigns, or the
    # condition where none is assigned. Names of data and bookkeeping are
    # tried before names of handshakes, states, arbitration and counters.
    function class_of(target,    name) {
      name = tolower(target)
      if (name ~ /^(sel_|is_)|data|pc$|_pc|mask|row|reg|cause|alloc|base|size|entry|operand|mapped|read_only|access_error|known|range|hit|reuse|rank|joined|open|below|share|reads|write_nxt|hazard|same|op_new|fault$|warp$|unit|opcode|lane|addr|quiet/)
        return "datapath"
      if (name ~ /valid|ready|state|grant|req|fire|stall|busy|count|credit|full|empty|take|pop|push|wait|pending|hold|done|idle|drain|flush|older|eldest|greedy|rr_|pick|candidate|rule_ok|dispatch|book|retire|slot|free|out_|enable|launch|issue|active|block|commit|raise|elig|prefer|seen|after_last|tail|head_nxt|age|load_|shift|access|write_ok|clear|exit_now|arrive|release|resp|accept/)
        return "control"
      return "datapath"
    }

    # Assigned signal of a line, without indices and structure
    function target_of(s,    t) {
      sub(/^assign +/, "", s)
      sub(/^[A-Za-z0-9_, ]+: */, "", s)
      if (!match(s, /^[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*(\.[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*)* *(<=|=)[^=]/))
        return ""
      t = substr(s, 1, RLENGTH)
      gsub(/\[[^]]*\]/, "", t)
      sub(/ *(<=|=).$/, "", t)
      sub(/^.*\./, "", t)
      return t
    }

    # Preprocessor sections hold the assertions and build options
    /^[ \t]*`(ifdef|ifndef)/ { pp_depth++; next }
    /^[ \t]*`endif/ { pp_depth--; next }
    pp_depth > 0 { next }
    /^[ \t]*module[ \t]/ { in_ports = 1; next }
    in_ports { if ($0 ~ /^[ \t]*\);/) in_ports = 0; next }
    {
      line = trim($0)
      if (line == "" || line ~ /^\/\//) next
      # A line that goes on from the one before keeps its statement target
      continued = (last_code !~ /(;|begin|end|else|:)$/ && last_code != "")
      last_code = line
      sub(/ *\/\/.*$/, "", last_code)
      if (!continued) statement = target_of(line)
      if (line ~ /^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|import|genvar|input|output|inout|function|for|end|endfunction|endmodule)([^A-Za-z0-9_]|$)/) next
      if (line ~ /^else *begin/ || line ~ /begin *: *[A-Za-z_]/) next
      if (line ~ /^[A-Za-z_][A-Za-z0-9_]*_t[ \[]/ || line ~ /^[A-Za-z_][A-Za-z0-9_]*::/) next
      if (line ~ /\$(error|fatal|warning|info|display)/) next
      if (line == "if (!i_rst_n) begin") next
      # Elaboration-time lines name only constants
      probe = line
      gsub(/[0-9]*'"'"'[sS]?[bdhoBDHO][0-9a-fA-FxXzZ_]+/, " ", probe)
      signals = 0
      words = split(probe, word, /[^A-Za-z0-9_]+/)
      for (k = 1; k <= words; k++)
        if (word[k] ~ /^[A-Za-z_]*[a-z]/ && !(word[k] in keyword)) signals++
      if (!signals) next
      if (!first_op(line)) next
      mutated = substr(line, 1, op_at - 1) op_new substr(line, op_at + op_len)
      printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, line, mutated, class_of(statement != "" ? statement : line)
    }
  ' "${units[@]}"
}

# Fixed random stream for shuf
stream() {
  openssl enc -aes-256-ctr -md sha256 -pass "pass:$stream_key" -nosalt </dev/zero 2>/dev/null
}

# Table so far
if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs, one RTL line each, applied only to copies of rtl/ by mutants/run.sh"
    printf '# id\tfile\tline\told\tnew\tclass\ttest\n'
  } >"$table"
fi

candidates | shuf --random-source=<(stream) | awk -F'\t' -v OFS='\t' \
  -v count="$count" -v unit_cap="$unit_cap" -v table="$table" '
  BEGIN {
    while ((getline row < table) > 0) {
      if (row ~ /^#/ || row == "") continue
      split(row, field, "\t")
      rows++
      number = field[1]; sub(/^m/, "", number)
      if (number + 0 > last_id) last_id = number + 0
      taken[field[2] "\t" field[4]] = 1
      per_unit[field[2]]++
      per_class[field[6]]++
    }
  }
  {
    if (rows >= count) next
    file = $1; class = $5
    if ((file "\t" $3) in taken || per_unit[file] >= unit_cap || per_class[class] >= count / 2) next
    taken[file "\t" $3] = 1
    per_unit[file]++
    per_class[class]++
    rows++
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t-\n", ++last_id, file, $2, $3, $4, class
  }
' >>"$table"

echo "draw: $(grep -vc '^#' "$table") rows in $table"
