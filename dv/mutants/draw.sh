#!/usr/bin/env bash
# Draw mutant lines from the RTL
#
# Usage: draw.sh [--rev REV] [--seed TEXT] [--control N] [--data N] [--only REGEX]
#
# Reads the RTL files committed at REV (HEAD by default), or those of them
# whose path matches REGEX, draws N control and N data-path lines with shuf
# from a seeded byte stream, picks one operator of operators.txt for each line
# and adds the rows to mutants.tsv. Existing rows are never changed, and a line
# already in the table is not drawn again.

set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(git -C "$here" rev-parse --show-toplevel)
table="$here/mutants.tsv"
operators="$here/operators.txt"

rev=HEAD
seed="quezon-dmc mutants 1"
control_count=15
data_count=15
only=.

while [[ $# -gt 0 ]]; do
  case "$1" in
    --rev) rev=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --control) control_count=$2; shift 2 ;;
    --data) data_count=$2; shift 2 ;;
    --only) only=$2; shift 2 ;;
    *) echo "draw: unknown option $1" >&2; exit 2 ;;
  esac
done

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Line scanner and operator engine
cat >"$work/lines.py" <<'PY'
import re
import sys

TARGET = r"(\{[^}]*\}|[A-Za-z_]\w*(\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*)"
ASSIGNMENT = re.compile(r"^(\s*(assign\s+)?" + TARGET + r"\s*(<=|=)\s)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|unique0?\s+case|priority\s+case|case[zx]?)\s*\(")
CASE_ITEM = re.compile(r"^(\s*([A-Z_][\w']*|\d+'[bdh][0-9a-fA-F_]+|\d+)(\s*,\s*[\w']+)*\s*:\s+)")
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|localparam|parameter|typedef|import|"
    r"genvar|input|output|inout|function|endfunction|task|endtask|module|endmodule|var|automatic|"
    r"for|always_ff|always_comb|always_latch|always|initial|generate|endgenerate|begin|end|endcase|"
    r"else|default|return\s*;)\b|^[A-Za-z_]\w*(_t|_e)\b\s+(\[.*\]\s*)?\w+|^\w+::\w+\s+\w+"
)
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|\w+\s*\()")
CONTROL_WORDS = set(
    "state valid vld ready rdy en enable enables cnt count ptr sel select req ack grant gnt full empty "
    "busy done take mode pend pending fire stall hit hits can ok tick start stop run running lock "
    "locked credit credits free alloc head tail wait issue accept open forced reserve due timer debt "
    "interval index idx cmd last first drain retry flush fence kill clear load push pop order turn "
    "starved starve age serving arready awready wready rready arvalid awvalid wvalid rvalid bvalid "
    "bready idle held go here other taken same down delay reopen rlast wlast split sr owed setup access".split()
)


def read_operators(path):
    operators = []
    for raw in open(path):
        if raw.startswith("#") or not raw.strip():
            continue
        name, pattern, replacement, _ = raw.rstrip("\n").split("\t")
        operators.append((name, re.compile(pattern), "" if replacement == "(delete)" else replacement))
    return operators


def split(text):
    # Keep a case label and an assignment target out of reach of the operators
    start = 0
    item = CASE_ITEM.match(text)
    if item and not CONDITION.match(text):
        start = len(item.group(1))
    body = text[start:]
    match = ASSIGNMENT.match(body)
    if match and not CONDITION.match(body):
        return text[: start + len(match.group(1))], text[start + len(match.group(1)):], match.group(3)
    return text[:start], body, None


NONBLOCKING = re.compile(r"((?:^|\))\s*" + TARGET + r"\s*)<=")
HIDDEN = "\x00"


def mutate(operator, text):
    _, pattern, replacement = operator
    prefix, expression, _ = split(text)
    # Hide the nonblocking assignment of a one-line if, so <= stays an assignment
    hidden = NONBLOCKING.sub(lambda match: match.group(1) + HIDDEN, expression)
    mutated, count = pattern.subn(replacement, hidden, count=1)
    if count == 0 or mutated == hidden:
        return None
    return prefix + mutated.replace(HIDDEN, "<=")


def is_control(name):
    words = re.split(r"[^a-z0-9]+|_", name.lower())
    return any(word in CONTROL_WORDS for word in words)


def scan(work, operators, files):
    for path in files:
        lines = open(f"{work}/{path}").read().split("\n")
        unit = path[len("rtl/"):-len(".sv")]
        depth = 0
        skip_depth = None
        in_header = False
        header_parens = 0
        in_typedef = False
        in_instance = False
        statement_class = "data"
        for number, text in enumerate(lines, start=1):
            stripped = text.strip()
            code = re.sub(r"//.*", "", stripped).strip()

            # Skip the simulation-only assertion blocks
            if code.startswith(("`ifdef", "`ifndef")):
                depth += 1
                if skip_depth is None and code.startswith("`ifndef") and "SYNTHESIS" in code:
                    skip_depth = depth
                continue
            if code.startswith("`endif"):
                if skip_depth == depth:
                    skip_depth = None
                depth -= 1
                continue
            if skip_depth is not None or code.startswith("`"):
                continue

            # Skip module headers, instances and their port connections
            if re.match(r"^module\b", code):
                in_header = True
                header_parens = 0
            if in_header:
                header_parens += code.count("(") - code.count(")")
                if header_parens <= 0 and code.endswith(";") and ")" in code:
                    in_header = False
                continue
            if INSTANCE.match(code) and not CONDITION.match(code) \
                    and not re.match(r"^(assign|if|for|case|return|else|end)\b", code):
                in_instance = True
            if in_instance:
                if code.endswith(");"):
                    in_instance = False
                continue
            if code.startswith((".", ")")):
                continue

            # Skip type bodies, declarations and comments
            if re.match(r"^typedef\b", code) and "{" in code and "}" not in code:
                in_typedef = True
                continue
            if in_typedef:
                if "}" in code:
                    in_typedef = False
                continue
            if not code or "\t" in text or code != stripped:
                continue
            if DECLARATION.match(code) and not CONDITION.match(code):
                continue
            if re.match(r"^(assert|assume|cover|property|sequence)\b", code):
                continue

            # Skip resets and elaboration-time conditions, which every test or none would catch
            if "rst_n" in code:
                continue
            if CONDITION.match(code) and (re.search(r"begin\s*:", code)
                                          or not re.search(r"\b[a-z]\w*", code[code.index("("):code.rfind(")") % (len(code) + 1)])):
                continue

            # Class the line by its condition or its assignment target
            _, _, target = split(text)
            if CONDITION.match(code):
                statement_class = "control"
                line_class = "control"
            elif target is not None:
                statement_class = "control" if is_control(target) else "data"
                line_class = statement_class
            elif re.match(r"^return\b", code) or re.match(r"^[-+|&^?:(~!]", code) \
                    or code.endswith((";", "|", "&", "||", "&&", "^", "?", ":", ",")):
                line_class = statement_class
            else:
                continue

            applicable = [op[0] for op in operators if mutate(op, text) is not None]
            if applicable:
                print("\t".join([f"{path}:{number}", path, str(number), unit, line_class,
                                 ",".join(applicable), text]))


if __name__ == "__main__":
    mode, operator_file = sys.argv[1], sys.argv[2]
    operators = read_operators(operator_file)
    if mode == "scan":
        scan(sys.argv[3], operators, sys.stdin.read().split())
    else:
        wanted = [op for op in operators if op[0] == sys.argv[3]]
        print(mutate(wanted[0], sys.argv[4]))
PY

# Give shuf a reproducible byte stream for a seed text
stream() {
  python3 -c '
import hashlib, signal, sys
signal.signal(signal.SIGPIPE, signal.SIG_DFL)
seed = sys.argv[1].encode()
out = sys.stdout.buffer
for counter in range(32768):
    out.write(hashlib.sha256(seed + b":" + str(counter).encode()).digest())
' "$1"
}

# Map a unit to the test that must catch its mutants
test_for_unit() {
  case "$1" in
    qz_wq*) echo "make test-wq" ;;
    qz_sched | qz_bank_timing | qz_rank_timing | qz_refresh) echo "make test-sched" ;;
    qz_ecc_enc | qz_ecc_dec*) echo "make test-ecc" ;;
    qz_phy_if) echo "make test-phy-if" ;;
    qz_axi_rd) echo "top:bursts_all" ;;
    qz_axi_wr) echo "top:strobes" ;;
    qz_fe | qz_fe_fifo) echo "top:backpressure" ;;
    qz_regs) echo "top:registers" ;;
    qz_regs_log) echo "top:ecc_single_bit" ;;
    qz_ram_* | qz_sync) echo "top:smoke" ;;
    *) echo "top:random_mix" ;;
  esac
}

# Export the RTL files of the revision
commit=$(git -C "$repo" rev-parse --verify "$rev^{commit}")
mkdir -p "$work/rtl"
git -C "$repo" ls-tree --name-only "$commit" rtl/ | grep -E '^rtl/qz_[a-z0-9_]+\.sv$' |
  grep -vE '^rtl/(qz_pkg|qz_ecc_pkg)\.sv$' | { grep -E -- "$only" || true; } >"$work/files.txt"
while read -r file; do
  git -C "$repo" show "$commit:$file" >"$work/$file"
done <"$work/files.txt"
echo "draw: $(wc -l <"$work/files.txt") RTL files at ${commit:0:12}"

# List candidate lines with their class and the operators that apply
python3 "$work/lines.py" scan "$operators" "$work" <"$work/files.txt" >"$work/candidates.tsv"
echo "draw: $(wc -l <"$work/candidates.tsv") candidate lines," \
  "$(awk -F'\t' '$5 == "control"' "$work/candidates.tsv" | wc -l) of them control"

# Refuse a seed that has drawn before
if [[ -f "$table" ]] && grep -qF "with seed \"$seed\"" "$table"; then
  echo "draw: seed \"$seed\" has drawn rows already, give a new one with --seed" >&2
  exit 1
fi

# Leave out lines that are already in the table
: >"$work/taken.txt"
rows=0
if [[ -f "$table" ]]; then
  awk -F'\t' '!/^#/ && $1 != "id" {print $2 ":" $3}' "$table" >"$work/taken.txt"
  rows=$(wc -l <"$work/taken.txt")
fi

# Draw the lines of each class
for class in control data; do
  count=$control_count
  [[ $class == data ]] && count=$data_count
  # Skip a class with no lines asked, since head -n 0 would stop shuf with a broken pipe
  if [[ $count -eq 0 ]]; then
    : >"$work/drawn_$class.txt"
    echo "draw: 0 $class lines asked"
    continue
  fi
  awk -F'\t' -v class="$class" '$5 == class {print $1}' "$work/candidates.tsv" |
    { grep -vxF -f "$work/taken.txt" || true; } |
    shuf --random-source=<(stream "$seed:$class") |
    head -n "$count" >"$work/drawn_$class.txt"
  drawn=$(wc -l <"$work/drawn_$class.txt")
  echo "draw: $drawn $class lines"
  if [[ $drawn -lt $count ]]; then
    echo "draw: only $drawn $class candidates left, $count asked" >&2
    exit 1
  fi
done

# Write the table header on the first draw
if [[ ! -f "$table" ]]; then
  {
    echo "# Deliberate test bugs: run.sh applies each row to a copy of the RTL, never to the product."
    printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\tstatus\n'
  } >"$table"
fi

# Pick an operator for each line and add its row
echo "# Drawn from commit $commit with seed \"$seed\"$([[ $only == . ]] || echo ", files matching $only")" >>"$table"
# Number new rows after the highest id ever used, so removed rows leave gaps
last_id=$(awk -F'\t' '/^M[0-9]+\t/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table")
next_id=$((last_id + 1))
while read -r key; do
  file=$(awk -F'\t' -v key="$key" '$1 == key {print $2}' "$work/candidates.tsv")
  line=$(awk -F'\t' -v key="$key" '$1 == key {print $3}' "$work/candidates.tsv")
  unit=$(awk -F'\t' -v key="$key" '$1 == key {print $4}' "$work/candidates.tsv")
  class=$(awk -F'\t' -v key="$key" '$1 == key {print $5}' "$work/candidates.tsv")
  ops=$(awk -F'\t' -v key="$key" '$1 == key {print $6}' "$work/candidates.tsv")
  old=$(awk -F'\t' -v key="$key" '$1 == key {print $7}' "$work/candidates.tsv")
  operator=$(tr ',' '\n' <<<"$ops" | shuf --random-source=<(stream "$seed:$key") -n 1)
  new=$(python3 "$work/lines.py" apply "$operators" "$operator" "$old")
  id=$(printf 'M%02d' "$next_id")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$unit" "$class" "$operator" \
    "$old" "$new" "$(test_for_unit "$unit")" "not run" >>"$table"
  echo "draw: $id $file:$line $class $operator"
  next_id=$((next_id + 1))
done < <(cat "$work/drawn_control.txt" "$work/drawn_data.txt")

echo "draw: table has $(grep -c '^M[0-9]' "$table") rows"
