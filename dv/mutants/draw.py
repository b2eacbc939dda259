#!/usr/bin/env python3
"""Draw mutant lines for one unit with shuf and append them to the mutant table."""

import argparse
import glob
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
SEED = ROOT / "dv/tests/cases/mutant_seed.bin"
COLUMNS = ["id", "unit", "class", "file", "line", "test", "old", "new", "waiver"]

# Operator list, in order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<", "<="),
    ("<=", "<"),
    (">", ">="),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    ("+", "-"),
    ("-", "+"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("'d", "off by one"),
    ("|", "&"),
    ("&", "|"),
    ("^", "|"),
    ("|=", "&="),
    ("^=", "|="),
]

TOKEN = re.compile(
    r"\s+|\d+'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|[A-Za-z_$][\w$]*"
    r"|<<<|>>>|===|!==|<<|>>|<=|>=|==|!=|&&|\|\||\+:|-:|\+\+|--|\+=|-=|\|=|&=|\^=|->|."
)
SKIPPED = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|import"
    r"|module|endmodule|package|endpackage|struct|enum|always_ff|always_comb|assert|cover|bind)\b"
)
TYPED_DECLARATION = re.compile(r"^[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*;$")
CONTROL_NAMES = re.compile(
    r"valid|enable|launch|started|advance|capture|write|phase|pair|index|first|last|active|issue"
    r"|correct|single_error|nonzero|match|rst_n|maint|bank|seed|threshold|track|\ben\b|\bread\b|(\b|_)ue(\b|_)"
)
OPERAND_END = re.compile(r"^([A-Za-z_$][\w$]*|\d.*|'[01xXzZ]|\)|\]|\})$")


def code_lines(path):
    """Yield (number, text, continued, kind) for statement lines outside ports, functions and declarations."""
    in_ports = False
    in_function = False
    previous_end = ";"
    context = ""
    texts = path.read_text().splitlines()
    lines = [text.split("//", 1)[0].strip() for text in texts]
    for number, code in enumerate(lines, 1):
        if not code:
            continue
        ending = previous_end
        previous_end = code
        continued = not re.search(r"(;|\bbegin|\bend|\{|\(|,)$", ending)
        if not continued:
            context = ""
        if re.match(r"^module\b", code):
            in_ports = True
            continue
        if in_ports:
            if code == ");" or code.endswith(");") and code.startswith(")"):
                in_ports = False
            continue
        if re.match(r"^function\b", code):
            in_function = True
            continue
        if in_function:
            in_function = not code.startswith("endfunction")
            continue
        if SKIPPED.match(code) or TYPED_DECLARATION.match(code):
            continue
        if re.match(r"^for\s*\(", code):
            continue

        # Parameter checks guard elaboration only. The check's begin may sit on
        # the line after the condition, so two lines are read ahead.
        following = " ".join([text for text in lines[number:] if text][:2])
        if re.search(r"\$(error|fatal)", code + " " + following):
            continue

        # Control or datapath, by the statement's target or the branch condition
        target = target_of(code)
        if target:
            context = target
        elif re.match(r"^(end\s+)?(else\s+)?if\b", code):
            context = "if " + code
        elif context.startswith("if "):
            context += " " + code
        kind = "control" if CONTROL_NAMES.search(context) else "datapath"
        yield number, texts[number - 1].strip(), continued, kind


def target_of(code):
    """Left-hand side of the assignment a line starts, if any."""
    tokens = [(m.start(), m.group()) for m in TOKEN.finditer(code) if not m.group().isspace()]
    tokens = tokens[statement_start(tokens):]
    depth = 0
    for index, (start, token) in enumerate(tokens):
        depth += token == "["
        depth -= token == "]"
        if depth == 0 and token in ("=", "<=", "|=", "^=", "&=", "+="):
            return " ".join(token for _, token in tokens[:index]) if lvalue(tokens[:index]) else None
    return None


def candidates(code, continued):
    """List (operator index, start, end, replacement) for every fault the list allows on a line."""
    tokens = [(m.start(), m.group()) for m in TOKEN.finditer(code) if not m.group().isspace()]
    found = []
    bracket = 0
    cast_groups = cast_parentheses(tokens)
    assignment_seen = False
    paren = 0
    first = statement_start(tokens)
    for index, (start, token) in enumerate(tokens):
        before = tokens[index - 1][1] if index else None
        after = tokens[index + 1][1] if index + 1 < len(tokens) else None
        binary = (before is not None and OPERAND_END.match(before)) or (before is None and continued)
        if token == "[":
            bracket += 1
        elif token == "]":
            bracket -= 1
        elif token == "(":
            paren += 1
        elif token == ")":
            paren -= 1
        if bracket > 0 or any(first <= index <= last for first, last in cast_groups):
            continue
        end = start + len(token)
        if token == "<=" and not assignment_seen and paren == 0 and lvalue(tokens[first:index]):
            assignment_seen = True
            continue
        if token in ("=", "<="):
            assignment_seen = True
        for op_index, (old, new) in enumerate(OPERATORS):
            if old == "'d":
                match = re.fullmatch(r"(\d+)'[dD](\d+)", token)
                if match:
                    width, value = int(match.group(1)), int(match.group(2))
                    shifted = value - 1 if value > 0 else value + 1
                    if shifted < 2**width:
                        found.append((op_index, start, end, f"{width}'d{shifted}"))
                continue
            if token != old:
                continue
            if old in ("+", "-", "|", "&", "^") and not binary:
                continue
            if old in ("+", "-") and after == "=":
                continue
            found.append((op_index, start, end, new))
    return found


def statement_start(tokens):
    """Index of the first token after an end, else, assign, case label or if (...) prefix."""
    index = 0
    while index < len(tokens) and tokens[index][1] in ("end", "else", "assign"):
        index += 1
    # A case item label, such as "TARGET_X: value_q <= ..."
    if (index + 1 < len(tokens) and re.fullmatch(r"[A-Za-z_]\w*", tokens[index][1])
            and tokens[index + 1][1] == ":"):
        index += 2
    if index < len(tokens) and tokens[index][1] == "if":
        depth = 0
        for close in range(index + 1, len(tokens)):
            depth += tokens[close][1] == "("
            depth -= tokens[close][1] == ")"
            if depth == 0:
                return close + 1
    return index


def cast_parentheses(tokens):
    """Token index ranges of width expressions in casts such as (W + 1)'(x)."""
    groups = []
    for index, (_, token) in enumerate(tokens):
        if token == "'" and index > 0 and tokens[index - 1][1] == ")":
            depth = 0
            for back in range(index - 1, -1, -1):
                if tokens[back][1] == ")":
                    depth += 1
                elif tokens[back][1] == "(":
                    depth -= 1
                    if depth == 0:
                        groups.append((back, index - 1))
                        break
    return groups


def lvalue(tokens):
    depth = 0
    for _, token in tokens:
        if token == "[":
            depth += 1
        elif token == "]":
            depth -= 1
        elif depth == 0 and not re.fullmatch(r"[A-Za-z_]\w*|\.", token):
            return False
    return bool(tokens)


def pool(files):
    lines = {}
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        for number, text, continued, kind in code_lines(path):
            code = text.split("//", 1)[0].rstrip()
            found = candidates(code, continued)
            if found:
                lines[f"{relative}:{number}"] = (kind, text, found)
    return lines


def changed_lines(files, revision):
    """Keys of the lines that git diff shows as added or changed since revision."""
    keys = set()
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        result = subprocess.run(["git", "-C", str(ROOT), "diff", "--unified=0", revision, "--", relative],
                                capture_output=True, text=True, check=True)
        for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
            start = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            keys.update(f"{relative}:{number}" for number in range(start, start + count))
    return keys


def shuffle(items, count=None):
    command = ["shuf", f"--random-source={SEED}"]
    if count is not None:
        command.append(f"--head-count={count}")
    result = subprocess.run(command, input="".join(f"{item}\n" for item in items), capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    rows = []
    removed = {}
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.startswith("# removed "):
                fields = text.split()
                removed[fields[2]] = fields[3]
            elif text and not text.startswith("#") and not text.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows, removed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit name for the table, such as jet")
    parser.add_argument("--files", required=True, help="glob of the unit's RTL, such as 'rtl/dct_jet*.sv'")
    parser.add_argument("--count", type=int, required=True, help="mutants to draw, half of them control")
    parser.add_argument("--test", required=True, help="test name in dv/tests.list that must catch them")
    parser.add_argument("--more", action="store_true", help="add rows to a unit that already has some")
    parser.add_argument("--kind", choices=["control", "datapath"], help="draw only this class, to replace rows")
    parser.add_argument("--list", action="store_true", help="print the eligible lines and draw nothing")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="draw only lines added or changed since this git revision")
    args = parser.parse_args()

    files = sorted(Path(name) for name in glob.glob(str(ROOT / args.files)))
    if not files:
        sys.exit(f"draw: no files match {args.files}")
    lines = pool(files)
    if args.changed_since:
        changed = changed_lines(files, args.changed_since)
        lines = {key: value for key, value in lines.items() if key in changed}

    if args.list:
        for key, (kind, code, found) in lines.items():
            print(f"{kind:8} {key:32} {len(found)} {code}")
        return

    rows, removed = read_table()
    if any(row["unit"] == args.unit for row in rows) and not args.more:
        sys.exit(f"draw: {args.unit} already has rows, and a unit is drawn once (use --more to add)")
    manifest = (ROOT / "dv/tests.list").read_text()
    if not re.search(rf"^{re.escape(args.test)}\s*\|", manifest, re.M):
        sys.exit(f"draw: {args.test} is not in dv/tests.list")

    # Lines already drawn, kept or removed, are never drawn again.
    taken = {f"{row['file']}:{row['line']}" for row in rows} | set(removed.values())
    quota = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    if args.kind:
        quota = {kind: args.count if kind == args.kind else 0 for kind in quota}
    drawn = []
    for kind in ("control", "datapath"):
        keys = [key for key, value in lines.items() if value[0] == kind]
        order = [key for key in shuffle(keys) if key not in taken]
        if len(order) < quota[kind]:
            sys.exit(f"draw: only {len(order)} {kind} lines left in {args.files}")
        drawn += order[: quota[kind]]

    numbers = [int(row["id"][1:]) for row in rows] + [int(name[1:]) for name in removed if name[1:].isdigit()]
    next_id = max(numbers, default=0) + 1
    new_rows = []
    for key in drawn:
        kind, code, found = lines[key]
        labels = [f"{op}:{start}" for op, start, _, _ in found]
        choice = shuffle(labels, 1)[0]
        op_index, start, end, replacement = found[labels.index(choice)]
        path, number = key.split(":")
        mutated = code[:start] + replacement + code[end:]
        new_rows.append([f"m{next_id:02d}", args.unit, kind, path, number, args.test, code, mutated, ""])
        next_id += 1

    if not TABLE.exists():
        TABLE.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for row in new_rows:
            table.write("\t".join(row) + "\n")
            print("\t".join(row[:6] + [f"{row[6]}  ->  {row[7]}"]))


HEADER = """\
# Mutant table. Every row is a deliberate test bug: run.py applies it to a copy of the
# tree under build/mutants/, never to the product RTL, and the named test must fail on it.
# Columns are tab separated. The old and new text are the whole line without its indent.
# A row leaves only if the mutant does not build or its line is gone, and then a
# "# removed <id> <file>:<line> <reason>" line stays so that the line is never drawn again.
# A waiver (at most two) gives the reason a survivor is accepted.
# The project keeps 30 mutants across its units. The row codec holds 4 and the jet finder 6,
# and every other unit draws its share in the landing where its own tests first pass.
"""

if __name__ == "__main__":
    main()
