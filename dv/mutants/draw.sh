#!/usr/bin/env bash
# Draw mutant lines from the unit RTL into dv/mutants/mutants.tsv: draw.sh [--list | --add COUNT [FILE[:FIRST-LAST]...]]
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=semnan-mutants
folders=(slice router monitor common)

usage() {
  echo "usage: $0 [--list | --add COUNT [FILE[:FIRST-LAST]...]]" >&2
  exit 2
}

add=0
list=0
only=()
case "${1:-}" in
  "") ;;
  --list) list=1 ;;
  --add)
    [[ "${2:-}" =~ ^[1-9][0-9]*$ ]] || usage
    add=$2
    shift 2
    only=("$@")
    ;;
  *) usage ;;
esac

# The first draw writes the table once; later draws only append rows
if [ "$list" -eq 0 ] && [ "$add" -eq 0 ] && [ -e "$table" ]; then
  echo "$table exists; use --add COUNT for a later draw" >&2
  exit 1
fi
if [ "$add" -gt 0 ] && [ ! -e "$table" ]; then
  echo "$table is missing; run $0 without --add first" >&2
  exit 1
fi

# Reproducible byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -md sha256 -nosalt </dev/zero 2>/dev/null
}

# Catching test, by folder and module. Slice modules run the unit runner whose
# testbench instantiates them, while the slice top and event merge need the
# whole design. Common modules go to the runner that instantiates them directly
# (tb_common for the RAMs, SECDED and lowest-one, the router for the FIFO and
# round-robin arbiter).
catching_test() {
  case "$1" in
    rtl/slice/smn_lock_*.sv | rtl/slice/smn_slice_arb.sv | rtl/slice/smn_arb_*.sv)
      printf 'lock_table\tdv/unit/lock_table/run.sh' ;;
    rtl/slice/smn_data_*.sv | rtl/slice/smn_resp_queue.sv | \
      rtl/slice/smn_wb_axi.sv | rtl/slice/smn_scrub_walk.sv)
      printf 'data\tdv/unit/data/run.sh' ;;
    rtl/slice/smn_atomic.sv)
      printf 'atomic\tdv/unit/atomic/run.sh' ;;
    rtl/slice/smn_stash.sv)
      printf 'stash\tdv/unit/stash/run.sh' ;;
    rtl/slice/smn_tag_*.sv | rtl/slice/smn_victim_sel.sv)
      printf 'tag_pipe\tdv/unit/tag_pipe/run.sh' ;;
    rtl/slice/smn_dir_decide.sv | rtl/slice/smn_tracker*.sv | rtl/slice/smn_snoop_engine.sv | \
      rtl/slice/smn_error_record.sv)
      printf 'tracker\tdv/unit/tracker/run.sh' ;;
    rtl/slice/*)
      printf 'slice\tpython3 dv/run.py test_flows' ;;
    rtl/router/*)
      printf 'router\tdv/unit/router/run.sh' ;;
    rtl/monitor/*)
      printf 'monitor\tdv/unit/monitor/run.sh' ;;
    rtl/common/smn_fifo.sv | rtl/common/smn_rr_arb.sv)
      printf 'common\tdv/unit/router/run.sh' ;;
    rtl/common/smn_onehot_mux.sv)
      printf 'common\tdv/unit/lock_table/run.sh' ;;
    rtl/common/*)
      printf 'common\tdv/unit/tag_pipe/run.sh' ;;
    *)
      echo "no catching test for $1" >&2
      exit 1 ;;
  esac
}

# Fault operators, shared by the candidate filter and the pick. Each returns
# the mutated code, or an empty string where it does not apply. Only the first
# match on a line is changed. Row N starts at operator (N - 1) mod 20 and takes
# the first that applies, in this order.
operators='
function is_word(c) { return c ~ /[A-Za-z0-9_]/ }

function at(s, i) { return (i < 1 || i > length(s)) ? "" : substr(s, i, 1) }

function put(s, i, n, text) { return substr(s, 1, i - 1) text substr(s, i + n) }

# first place of tok whose neighbours are not in before and after
function find(s, tok, before, after,    i, n, rest, p) {
  n = length(tok)
  i = 1
  while (1) {
    rest = substr(s, i)
    p = index(rest, tok)
    if (p == 0) return 0
    p += i - 1
    if (index(before, at(s, p - 1)) == 0 || at(s, p - 1) == "")
      if (index(after, at(s, p + n)) == 0 || at(s, p + n) == "")
        return p
    i = p + 1
  }
}

function swap(s, tok, before, after, text,    p) {
  p = find(s, tok, before, after)
  return p ? put(s, p, length(tok), text) : ""
}

# "+ 1" or "- 1" as a whole decimal literal
function literal_one(s, sign,    i, p, q) {
  for (i = 1; i <= length(s); i++) {
    if (at(s, i) != sign || at(s, i - 1) == sign || at(s, i + 1) == sign) continue
    q = i + 1
    if (at(s, q) == " ") q++
    if (at(s, q) == "1" && !is_word(at(s, q + 1)) && at(s, q + 1) != "\047")
      return put(s, q, 1, "2")
  }
  return ""
}

# "if (cond)" becomes "if (!(cond))"
function invert_if(s,    p, i, depth, c) {
  if (!match(s, /^(end +)?(else +)?if *\(/)) return ""
  p = RSTART + RLENGTH
  depth = 1
  for (i = p; i <= length(s); i++) {
    c = at(s, i)
    if (c == "(") depth++
    if (c == ")" && --depth == 0)
      return substr(s, 1, p - 1) "!(" substr(s, p, i - p) ")" substr(s, i)
  }
  return ""
}

# a variable index "[name]" becomes "[name + 1]" or "[name - 1]"
function shift_index(s, sign,    off, p) {
  off = 0
  while (match(substr(s, off + 1), /\[[a-z][A-Za-z0-9_]*\]/)) {
    p = off + RSTART
    if (is_word(at(s, p - 1)) || at(s, p - 1) == "]" || at(s, p - 1) == ")")
      return substr(s, 1, p + RLENGTH - 2) " " sign " 1" substr(s, p + RLENGTH - 1)
    off = p
  }
  return ""
}

function fill_flip(s,    p, q) {
  p = find(s, "\0470", "0123456789abcdefhoxzABCDEFHOXZ_", "0123456789_")
  q = find(s, "\0471", "0123456789abcdefhoxzABCDEFHOXZ_", "0123456789_")
  if (p && (!q || p < q)) return put(s, p, 2, "\0471")
  if (q) return put(s, q, 2, "\0470")
  return ""
}

function mutate(op, s) {
  if (op == "eq-ne") return swap(s, "==", "=!<>", "=", "!=")
  if (op == "and-or") return swap(s, "&&", "&", "&", "||")
  if (op == "lt-le") return swap(s, "<", "<", "<=", "<=")
  if (op == "plus-one-two") return literal_one(s, "+")
  if (op == "not-removed") return swap(s, "~", "^", "&|^", "")
  if (op == "if-inverted") return invert_if(s)
  if (op == "one-zero") return swap(s, "1\0471", "0123456789", "01", "1\0470")
  if (op == "bitor-bitand") return swap(s, "|", "|", "|-=", "&")
  if (op == "index-plus") return shift_index(s, "+")
  if (op == "ne-eq") return swap(s, "!=", "", "=", "==")
  if (op == "or-and") return swap(s, "||", "|", "|", "&&")
  if (op == "gt-ge") return swap(s, ">", "-=>", ">=", ">=")
  if (op == "minus-one-two") return literal_one(s, "-")
  if (op == "lnot-removed") return swap(s, "!", "", "=", "")
  if (op == "zero-one") return swap(s, "1\0470", "0123456789", "01", "1\0471")
  if (op == "bitand-bitor") return swap(s, "&", "&", "&", "|")
  if (op == "index-minus") return shift_index(s, "-")
  if (op == "ge-gt") return swap(s, ">=", ">", "", ">")
  if (op == "fill-flip") return fill_flip(s)
  if (op == "xor-or") return swap(s, "^", "~", "~", "|")
  return ""
}

BEGIN {
  count = split("eq-ne and-or lt-le plus-one-two not-removed if-inverted one-zero " \
                "bitor-bitand index-plus ne-eq or-and gt-ge minus-one-two lnot-removed " \
                "zero-one bitand-bitor index-minus ge-gt fill-flip xor-or", ops, " ")
}
'

# Candidate lines and their class. A candidate is a line of logic to which at
# least one operator applies. Skipped: comments, module headers, declarations,
# instance port lists, macro calls and their continuation lines (assertions and
# covers), simulation-only blocks, system tasks and strings, reset conditions,
# loop, process and generate headers, and keyword-only lines (begin, end, else,
# default).
#
# Control: an if, case or case item line, a line with a ? select, an assignment
# to a name with a control word among its underscore-separated parts (valid,
# ready, enable, state, count, pointer, credit, grant, full, empty, and the rest
# of control_words below), or a line that assigns nothing but holds a
# comparison or logical operator. Everything else is data.
candidates='
function statement_type(s,    word) {
  word = s
  sub(/[^A-Za-z0-9_:].*/, "", word)
  return word
}

function target_name(s,    lhs, p) {
  lhs = s
  p = index(lhs, "<=")
  if (p) lhs = substr(lhs, 1, p - 1)
  else {
    if (!match(lhs, /[^=!<>]=[^=]/)) return ""
    lhs = substr(lhs, 1, RSTART)
  }
  sub(/^ *(assign|else|if *\(.*\)) +/, "", lhs)
  gsub(/\[[^]]*\]/, "", lhs)
  gsub(/[^A-Za-z0-9_.]+/, " ", lhs)
  sub(/ +$/, "", lhs)
  sub(/.* /, "", lhs)
  return tolower(lhs)
}

function is_control(s,    name, parts, n, i) {
  if (s ~ /^(end +)?(else +)?if *\(/ || s ~ /(^|[^A-Za-z0-9_])(unique +|priority +)?case[zx]? *\(/) return 1
  if (s ~ /\?/) return 1
  if (s ~ /^[A-Za-z0-9_:\047, ]+: *(begin|[A-Za-z_])/ && s !~ /^default/) return 1
  name = target_name(s)
  if (name != "") {
    n = split(name, parts, /[._]/)
    for (i = 1; i <= n; i++)
      if (parts[i] in control_words) return 1
    return 0
  }
  return s ~ /==|!=|&&|\|\||[^<]<[^<=]|[^->=]>[^>=]|!/
}

BEGIN {
  split("valid vld ready rdy en enable enables state states count counter cnt ptr pointer " \
        "credit credits grant grants gnt busy full empty stall pending hit sel select head " \
        "tail fire ack done retry kill idle hold start push pop wr rd go next", words, " ")
  for (i in words) control_words[words[i]] = 1
  split("input output inout logic wire reg bit byte int integer shortint longint genvar " \
        "parameter localparam typedef struct enum union import package endpackage module " \
        "endmodule function endfunction task endtask interface endinterface modport " \
        "automatic var signed unsigned for foreach while always always_ff always_comb " \
        "always_latch initial final generate endgenerate assert assume cover property " \
        "sequence begin end else endcase", words, " ")
  for (i in words) skip_words[words[i]] = 1
}

FNR == 1 {
  header = 0
  block = 0
  macro = 0
  simulation = 0
}

{
  line = $0
  code = line

  # Block comments
  if (block) {
    if (index(code, "*/")) block = 0
    next
  }
  if (index(code, "/*")) {
    if (!index(code, "*/")) block = 1
    next
  }
  sub(/\/\/.*/, "", code)
  gsub(/^[ ]+|[ ]+$/, "", code)
  if (code == "") next

  # Simulation-only regions
  if (code ~ /^`ifn?def/) {
    if (simulation || code ~ /^`ifndef +SYNTHESIS/) simulation++
    next
  }
  if (simulation) {
    if (code ~ /^`endif/) simulation--
    next
  }

  # Macro calls and their continuation lines
  if (macro > 0 || index(code, "`")) {
    text = code
    opened = gsub(/\(/, "(", text)
    closed = gsub(/\)/, ")", text)
    macro += opened - closed
    if (macro < 0) macro = 0
    next
  }

  # Module header up to its closing ");"
  if (code ~ /^module /) header = 1
  if (header) {
    if (code ~ /^\) *;/ || code ~ /\) *;$/ && code !~ /^module .*#\(/) header = 0
    next
  }

  if (code ~ /\$(display|write|error|fatal|warning|info|finish|stop)|"/) next
  if (code ~ /rst_n/) next
  if (code ~ /^[.)#]/) next
  if (code ~ /^[A-Za-z_][A-Za-z0-9_]* *#\(/ || code ~ /^[A-Za-z_][A-Za-z0-9_]* +[A-Za-z_][A-Za-z0-9_]* *\($/) next
  if (code ~ /^(end|begin|else|endcase|default)( |:|;|$)/ && code ~ /^[a-z: ]*(begin)?( *: *[A-Za-z0-9_]+)?$/) next

  first = statement_type(code)
  if (first in skip_words && first != "else" && first != "end") next
  # Declarations of user types, and generate blocks
  if (first ~ /(_t|::[A-Za-z0-9_]+)$/ || first == "T") next
  if (first != "return" && code ~ /^[A-Za-z_][A-Za-z0-9_:]*( *\[[^]]*\])* +[A-Za-z_][A-Za-z0-9_]*( *\[[^]]*\])*( *, *[A-Za-z_][A-Za-z0-9_]*( *\[[^]]*\])*)* *;$/) next
  if (code ~ /begin *: *g/) next

  for (k = 1; k <= count; k++)
    if (mutate(ops[k], code) != "") break
  if (k > count) next

  folder = FILENAME
  sub(/^rtl\//, "", folder)
  sub(/\/.*/, "", folder)
  printf "%s\t%s\t%d\t%s\t%s\n", folder, FILENAME, FNR, is_control(code) ? "control" : "data", code
}
'

# Pick the fault of each drawn row: id, file, line, class, code
pick='
{
  start = ($1 - 1) % count
  for (k = 0; k < count; k++) {
    op = ops[(start + k) % count + 1]
    new = mutate(op, $5)
    if (new != "" && new != $5) break
  }
  if (k == count) {
    print "no operator applies to " $2 ":" $3 > "/dev/stderr"
    exit 1
  }
  printf "%s\t%s\t%s\t%s\t%s\t%s\n", $1, $2, $3, $4, op, new
}
'

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidates in file order, without lines already in the table. The draw reads
# the committed files, so edits in progress elsewhere in the tree do not move it.
mkdir "$work/tree"
git archive HEAD "${folders[@]/#/rtl/}" | tar -x -C "$work/tree"
(
  cd "$work/tree"
  files=()
  for folder in "${folders[@]}"; do
    for file in rtl/"$folder"/*.sv; do
      files+=("$file")
    done
  done
  awk -F '\t' "$operators$candidates" "${files[@]}"
) >"$work/all.tsv"
if [ "$list" -eq 1 ]; then
  cat "$work/all.tsv"
  exit 0
fi
# A later draw can be kept to the files named after its count, for units built
# after the first draw, and to a line range of a file (FILE:FIRST-LAST) for a
# feature added to an older file
if [ "${#only[@]}" -gt 0 ]; then
  for entry in "${only[@]}"; do
    file=${entry%%:*}
    [ -e "$work/tree/$file" ] || { echo "$file is not in the committed tree" >&2; exit 1; }
    if [ "$file" != "$entry" ] && ! [[ "${entry#*:}" =~ ^[0-9]+-[0-9]+$ ]]; then
      echo "$entry: the range must be FIRST-LAST" >&2
      exit 1
    fi
  done
  awk -F '\t' '
    NR == FNR {
      file = $0
      first = 1
      last = 1e9
      if (index(file, ":")) {
        split(substr(file, index(file, ":") + 1), range, "-")
        file = substr(file, 1, index(file, ":") - 1)
        first = range[1]
        last = range[2]
      }
      ranges[file] = ranges[file] " " first "-" last
      next
    }
    $2 in ranges {
      count = split(ranges[$2], each, " ")
      for (i = 1; i <= count; i++) {
        split(each[i], bounds, "-")
        if ($3 >= bounds[1] + 0 && $3 <= bounds[2] + 0) { print; break }
      }
    }' <(printf '%s\n' "${only[@]}") "$work/all.tsv" >"$work/only.tsv"
  mv "$work/only.tsv" "$work/all.tsv"
fi
if [ "$add" -gt 0 ]; then
  awk -F '\t' 'NR == FNR { if ($1 ~ /^[0-9]+$/) { taken[$3 "\t" $4] = 1; taken[$3 "\t" $5] = 1 }; next }
               !(($2 "\t" $3) in taken) && !(($2 "\t" $5) in taken)' \
    "$table" "$work/all.tsv" >"$work/candidates.tsv"
  next_id=$(awk -F '\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 1 }' "$table")
  total=$add
else
  cp "$work/all.tsv" "$work/candidates.tsv"
  next_id=1
  total=30
fi

# Quotas: half control, each class spread over the folders in proportion to
# its candidates (largest remainder), and at least one per folder where the
# class total allows it
quotas() {
  local class=$1 wanted=$2
  awk -F '\t' -v class="$class" -v wanted="$wanted" -v order="${folders[*]}" '
    $4 == class { lines[$1]++; all++ }
    END {
      n = split(order, name, " ")
      given = 0
      for (i = 1; i <= n; i++) {
        exact = all ? wanted * lines[name[i]] / all : 0
        quota[i] = int(exact)
        left[i] = exact - quota[i]
        given += quota[i]
      }
      while (given < wanted) {
        best = 0
        for (i = 1; i <= n; i++)
          if (lines[name[i]] > quota[i] && (!best || left[i] > left[best])) best = i
        quota[best]++
        left[best] = -1
        given++
      }
      if (wanted >= n) {
        for (i = 1; i <= n; i++) {
          if (quota[i] > 0 || !lines[name[i]]) continue
          most = 1
          for (j = 2; j <= n; j++) if (quota[j] > quota[most]) most = j
          quota[most]--
          quota[i]++
        }
      }
      for (i = 1; i <= n; i++) print name[i], quota[i]
    }' "$work/candidates.tsv"
}

# Draw
: >"$work/drawn.tsv"
control_total=$(((total + 1) / 2))
for class in control data; do
  wanted=$([ "$class" = control ] && echo "$control_total" || echo $((total - control_total)))
  while read -r folder quota; do
    [ "$quota" -gt 0 ] || continue
    awk -F '\t' -v folder="$folder" -v class="$class" '$1 == folder && $4 == class' \
      "$work/candidates.tsv" >"$work/pool.tsv"
    shuf -n "$quota" --random-source=<(random_source "$seed:$next_id:$class:$folder") \
      "$work/pool.tsv" >>"$work/drawn.tsv"
  done < <(quotas "$class" "$wanted")
done

# Number the rows in file order and pick each fault
sort -t $'\t' -k2,2 -k3,3n "$work/drawn.tsv" |
  awk -F '\t' -v first="$next_id" -v OFS='\t' '{ print first + NR - 1, $2, $3, $4, $5 }' |
  awk -F '\t' "$operators$pick" >"$work/faults.tsv"

# Table
if [ "$add" -eq 0 ]; then
  {
    echo "# Deliberate test bugs: run.py applies each row to a copy of the repository, never to the design. Rows are only ever added."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tclass\toperator\n'
  } >"$table"
fi
while IFS=$'\t' read -r id file line class op new; do
  old=$(awk -F '\t' -v file="$file" -v line="$line" '$2 == file && $3 == line { print $5 }' \
    "$work/drawn.tsv")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$(catching_test "$file" | cut -f1)" \
    "$file" "$line" "$old" "$new" "$(catching_test "$file" | cut -f2)" "$class" "$op" >>"$table"
done <"$work/faults.tsv"

echo "$(wc -l <"$work/faults.tsv") rows written to $table"
