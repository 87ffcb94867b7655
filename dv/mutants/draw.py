#!/usr/bin/env python3
"""Draw RTL lines with shuf and plant one fault in each, written as a mutant table."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
HEADER = [
    "# Mutant table: deliberate test bugs, each planted in a copy of the RTL by dv/mutants/run.sh.",
    "# The product RTL is never changed. Rows were produced by dv/mutants/draw.py, except the rows",
    "# that doc/mutants.rst names as written by hand.",
    "# A row leaves only if it does not build or its line is gone. Later draws only add rows.",
    "# status: blank, or 'waived: <reason>' or 'equivalent: <reason>' for a known survivor.",
]

SKIP_WORDS = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|localparam|parameter|typedef|genvar|import|"
    r"input|output|inout|module|endmodule|function|endfunction|task|endtask|generate|"
    r"endgenerate|case|unique|priority|endcase|for|always_ff|always_comb|always_latch|always|"
    r"initial|default|assert|assume|cover|[a-z]\w*_[te])\b")
BLOCK_ONLY = re.compile(r"^(end|begin|else|end\s+else|else\s+begin|end\s+else\s+begin)?"
                        r"(\s*:\s*\w+)?$")
CASE_LABEL = re.compile(r"^[\w'.]+(\s*,\s*[\w'.]+)*\s*:(?!:)")
WORD = re.compile(r"[\w.$']")


# Find the parts of a statement line
def code_part(text):
    return text.split("//", 1)[0].rstrip()


def assign_end(code):
    """Index just past the assignment operator of a statement, or 0 for none."""
    depth = 0
    match = re.match(r"\s*(assign\s+)?[A-Za-z_]", code)
    if not match:
        return 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "(":
            return 0
        elif depth == 0 and code.startswith("<=", index):
            return index + 2
        elif depth == 0 and char == "=" and code[index - 1] not in "=!<>" \
                and not code.startswith("==", index):
            return index + 1
    return 0


def depth_map(code):
    """Bracket depth and paren depth before every character."""
    brackets, parens, depths = 0, 0, []
    for char in code:
        if char == "]":
            brackets -= 1
        if char == ")":
            parens -= 1
        depths.append((brackets, parens))
        if char == "[":
            brackets += 1
        if char == "(":
            parens += 1
    return depths


def find_operator(code, start, pattern, outside_brackets=True):
    depths = depth_map(code)
    for match in re.finditer(pattern, code[start:]):
        index = start + match.start()
        if outside_brackets and depths[index][0] > 0:
            continue
        return match
    return None


def binary_before(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def operand_end(code, index):
    while index < len(code) and code[index] == " ":
        index += 1
    start = index
    if index < len(code) and code[index] in "!~":
        index += 1
    while index < len(code):
        char = code[index]
        if char in "([":
            closing = ")" if char == "(" else "]"
            depth = 0
            while index < len(code):
                if code[index] == char:
                    depth += 1
                elif code[index] == closing:
                    depth -= 1
                    if depth == 0:
                        break
                index += 1
            index += 1
        elif WORD.match(char):
            index += 1
        else:
            break
    return index if index > start else None


# Operators, each returning the mutated code or None
def op_eq_ne(code, start):
    match = find_operator(code, start, r"(?<![=!<>])(==|!=)(?!=)", False)
    if not match:
        return None
    swap = "!=" if match.group(1) == "==" else "=="
    return code[:match.start() + start] + swap + code[match.end() + start:]


def op_and_or(code, start):
    match = find_operator(code, start, r"(&&|\|\|)", False)
    if not match:
        return None
    swap = "||" if match.group(1) == "&&" else "&&"
    return code[:match.start() + start] + swap + code[match.end() + start:]


def op_compare(code, start, symbol):
    pattern = r"(?<![<>=!%s])%s(=?)(?![%s=>])" % (symbol, symbol, symbol)
    if symbol == ">":
        pattern = r"(?<![<>=!\-|])>(=?)(?![>=])"
    match = find_operator(code, start, pattern)
    if not match:
        return None
    swap = symbol if match.group(1) else symbol + "="
    return code[:match.start() + start] + swap + code[match.end() + start:]


def op_lt_le(code, start):
    return op_compare(code, start, "<")


def op_gt_ge(code, start):
    return op_compare(code, start, ">")


def op_add_sub(code, start):
    depths = depth_map(code)
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=])", code[start:]):
        index = start + match.start()
        if depths[index][0] == 0 and binary_before(code, index):
            swap = "-" if match.group(1) == "+" else "+"
            return code[:index] + swap + code[index + 1:]
    return None


def op_inc_zero(code, start):
    match = find_operator(code, start, r"[+\-]\s*(1'b1|1'd1|1)(?![\w'])")
    if not match:
        return None
    index = start + match.start(1)
    zero = match.group(1).replace("1", "0", 1) if match.group(1) == "1" else \
        match.group(1)[:-1] + "0"
    return code[:index] + zero + code[start + match.end(1):]


def op_invert(code, start):
    match = re.search(r"\bif\s*\(", code)
    if match:
        close = operand_end(code, match.end() - 1)
        if close is None:
            return None
        inner = code[match.end():close - 1]
        return code[:match.end()] + "!(" + inner + ")" + code[close - 1:]
    # Invert only a one-bit value: a logic expression or a valid or ready flag
    if start and code.endswith(";"):
        rhs = code[start:-1].strip()
        if re.fullmatch(r"[\d'][\w']*", rhs):
            return None
        logical = re.search(r"&&|\|\||==|!=|^!|[<>]", rhs) and "?" not in rhs
        if logical or re.search(r"valid|ready", code[:start]) and "?" not in rhs:
            return code[:start] + " !(" + rhs + ");"
    return None


def op_const(code, start):
    match = find_operator(code, start, r"1'b([01])", False)
    if not match:
        return None
    index = start + match.start(1)
    return code[:index] + ("0" if match.group(1) == "1" else "1") + code[index + 1:]


def op_drop_term(code, start):
    depths = depth_map(code)
    for match in re.finditer(r"(&&|\|\||(?<![&|])[&|](?![&|=]))", code[start:]):
        index = start + match.start()
        if depths[index][0] > 0 or not binary_before(code, index):
            continue
        end = operand_end(code, start + match.end())
        if end is None:
            continue
        left = code[:index].rstrip()
        return left + code[end:] if code[end:end + 1] in ")];" else left + " " + code[end:].lstrip()
    return None


def op_swap_arms(code, start):
    depths = depth_map(code)
    question = find_operator(code, start, r"\?")
    if not question:
        return None
    first = start + question.start()
    level = depths[first]
    colon = end = None
    for index in range(first + 1, len(code)):
        if colon is None and code[index] == ":" and depths[index] == level:
            colon = index
        elif colon is not None and (depths[index][1] < level[1] or
                                    (code[index] == ";" and depths[index] == level)):
            end = index
            break
    if colon is None or end is None:
        return None
    true_arm = code[first + 1:colon].strip()
    false_arm = code[colon + 1:end].strip()
    return f"{code[:first + 1]} {false_arm} : {true_arm}{code[end:]}"


def op_fill(code, start):
    match = find_operator(code, start, r"(?<![\w'])'([01])(?!\w)", False)
    if not match:
        return None
    index = start + match.start(1)
    return code[:index] + ("1" if match.group(1) == "0" else "0") + code[index + 1:]


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("and_or", op_and_or),
    ("lt_le", op_lt_le),
    ("gt_ge", op_gt_ge),
    ("add_sub", op_add_sub),
    ("inc_zero", op_inc_zero),
    ("invert", op_invert),
    ("const", op_const),
    ("drop_term", op_drop_term),
    ("swap_arms", op_swap_arms),
    ("fill", op_fill),
]


def mutate(text, row):
    """Apply the first matching operator, starting at the row's place in the list."""
    indent = text[:len(text) - len(text.lstrip())]
    code = code_part(text.strip())
    comment = text.strip()[len(code):]
    start = assign_end(code)
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(row + step) % len(OPERATORS)]
        if name == "invert" and not is_control(code, start):
            continue
        new = operator(code, start)
        if new and new != code:
            return name, indent + new + comment
    return None, None


def is_control(code, start):
    body = code[start:] if start else code
    if re.search(r"\bif\b|\?|&&|\|\||==|!=|valid|ready|state", code if not start else body):
        return True
    if re.search(r"valid|ready|state", code[:start]):
        return True
    if CASE_LABEL.match(code.strip()):
        return True
    return bool(re.search(r"(?<![<>=!])<(?![<])|(?<![<>=!\-])>(?![>])", body))


# List the candidate lines of one file
def candidates(path):
    rows = []
    skip_depth = 0
    in_header = in_instance = in_assign = False
    always_depth = None
    reset_level = None
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines, 1):
        code = code_part(text).strip()
        if skip_depth:
            if re.match(r"`(ifdef|ifndef)\b", code):
                skip_depth += 1
            elif code.startswith("`endif"):
                skip_depth -= 1
            continue
        if re.match(r"`ifndef\s+SYNTHESIS\b", code):
            skip_depth = 1
            continue
        if not code or code.startswith("`"):
            continue
        if re.match(r"module\b", code):
            in_header = True
        if in_header:
            in_header = not code.startswith(");")
            continue
        if re.match(r"\w+\s+(#\s*\(|\w+\s*\()", code) and not SKIP_WORDS.match(code) \
                and not re.match(r"(if|assign|else)\b", code):
            in_instance = True
        if in_instance:
            in_instance = not code.endswith(");")
            continue
        if re.match(r"always", code):
            always_depth = 0
        if re.match(r"assign\b", code):
            in_assign = True
        inside = always_depth is not None or in_assign
        statement = inside and not SKIP_WORDS.match(code) and not BLOCK_ONLY.match(code)

        # Skip reset values, whose faults only show before the first load
        if reset_level is not None:
            if re.match(r"end\b", code) and always_depth == reset_level + 1:
                reset_level = None
            statement = False
        elif always_depth is not None and re.match(r"if\s*\(\s*!\s*i_(rst_n|presetn)\b", code):
            reset_level = always_depth
            statement = False
        if always_depth is not None:
            always_depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if always_depth <= 0 and (re.search(r"\bend\b", code) or
                                      (code.endswith(";") and "begin" not in code)):
                always_depth = None
        if in_assign and code.endswith(";"):
            in_assign = False
        if not statement or "$" in code:
            continue
        kind = "control" if is_control(code, assign_end(code)) else "datapath"
        if mutate(text, 0)[0] is None:
            continue
        rows.append((number, kind, text))
    return rows


def list_files(filelist, seen=None):
    """Every word of a file list and of the lists it names with -f, paths as the list gives them."""
    seen = set() if seen is None else seen
    path = os.path.join(ROOT, filelist)
    if filelist in seen or not os.path.exists(path):
        return []
    seen.add(filelist)
    words = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("//", 1)[0].split()
            if len(fields) == 2 and fields[0] == "-f":
                words += list_files(fields[1], seen)
            else:
                words += fields
    return words


def default_test(unit, relpath):
    lists = [os.path.join(ROOT, "dv", "tests.list")] + \
        sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "tests_*.list")))
    tests = []
    for path in lists:
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) >= 3:
                    tests.append((fields[0], fields[2]))
    if any(name == unit for name, _ in tests):
        return unit
    for name, filelist in tests:
        if relpath in list_files(filelist):
            return name
    return unit


def changed_lines(relpath, revision):
    """Line numbers of a file that were added or changed since a git revision."""
    result = subprocess.run(["git", "diff", "--no-color", "-U0", revision, "--", relpath],
                            cwd=ROOT, stdout=subprocess.PIPE, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        first = int(match.group(1))
        numbers.update(range(first, first + int(match.group(2) or 1)))
    return numbers


def shuf(entries, count, seed):
    if count <= 0 or not entries:
        return []
    command = f"shuf --random-source=<(yes {seed}) -n {count}"
    result = subprocess.run(["bash", "-c", command], input="\n".join(entries) + "\n",
                            stdout=subprocess.PIPE, text=True, check=True)
    return result.stdout.split()


def shares(sizes, count):
    """Split count in proportion to sizes, at least one for every non-empty unit."""
    units = [unit for unit in sizes if sizes[unit]]
    total = sum(sizes.values())
    if not units or count <= 0:
        return {}
    base = {unit: max(1, count * sizes[unit] // total) if count >= len(units) else 0
            for unit in units}
    while sum(base.values()) > count:
        unit = max(units, key=lambda name: (base[name], name))
        base[unit] -= 1
    order = sorted(units, key=lambda name: (-(count * sizes[name] / total - base[name]), name))
    for index in range(count - sum(base.values())):
        base[order[index % len(order)]] += 1
    return {unit: min(base[unit], sizes[unit]) for unit in units}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="space-separated units (default: all)")
    parser.add_argument("--out", default=TABLE)
    parser.add_argument("--append", action="store_true")
    parser.add_argument("--replace", default="",
                        help="id of a row whose line is gone: drop it and draw one line of its "
                             "unit and kind in its place")
    parser.add_argument("--files", default="",
                        help="space-separated RTL files without rows, added to units that have "
                             "rows (with --append)")
    parser.add_argument("--since", default="",
                        help="git revision: draw only lines added or changed since it, also in "
                             "units that have rows (with --append)")
    args = parser.parse_args()

    # Read the existing table
    existing = []
    if os.path.exists(args.out):
        if not args.append:
            sys.exit(f"draw: {os.path.relpath(args.out, ROOT)} exists, use --append to add units")
        with open(args.out) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if line.strip() and not line.startswith("#")][1:]
    drawn = {row[1] for row in existing}
    taken = {(row[2], row[3]) for row in existing}
    if args.since and (not args.append or args.files or args.replace):
        sys.exit("draw: --since needs --append and cannot go with --files or --replace")

    # Check that every added file is new to a drawn unit
    new_files = {os.path.normpath(relpath) for relpath in args.files.split()}
    if new_files and (not args.append or args.units or args.replace):
        sys.exit("draw: --files needs --append and cannot go with --units or --replace")
    for relpath in sorted(new_files):
        unit = os.path.basename(relpath)[4:-3].split("_")[0]
        if unit not in drawn:
            sys.exit(f"draw: unit {unit} of {relpath} has no rows, use --units")
        if any(row[2] == relpath for row in existing):
            sys.exit(f"draw: {relpath} already has rows")

    # Drop a row whose line is gone and draw its unit and kind again
    kinds = ("control", "datapath")
    if args.replace:
        gone = [row for row in existing if row[0] == args.replace]
        if not gone:
            sys.exit(f"draw: no row {args.replace}")
        existing = [row for row in existing if row[0] != args.replace]
        args.units, kinds, args.count = gone[0][1], (gone[0][4],), 1
        drawn.discard(gone[0][1])
        taken = {(row[2], row[3]) for row in existing}

    # Collect candidates per unit and kind
    files = sorted(path for path in glob.glob(os.path.join(ROOT, "rtl", "tgr_*.sv"))
                   if os.path.basename(path) not in ("tgr_pkg.sv", "tgr_top.sv"))
    unknown = sorted(new_files - {os.path.relpath(path, ROOT) for path in files})
    if unknown:
        sys.exit(f"draw: not an RTL file of a unit: {' '.join(unknown)}")
    wanted = set(args.units.split())
    pool = {"control": {}, "datapath": {}}
    every = {"control": {}, "datapath": {}}
    texts = {}
    for path in files:
        relpath = os.path.relpath(path, ROOT)
        unit = os.path.basename(path)[4:-3].split("_")[0]
        found = candidates(path)

        # Count an added file apart from its unit, so that it gets its own share
        group = relpath if relpath in new_files else unit
        for number, kind, text in found:
            every[kind][group] = every[kind].get(group, 0) + 1
        if new_files:
            if relpath not in new_files:
                continue
        elif args.since:
            if wanted and unit not in wanted:
                continue
            changed = changed_lines(relpath, args.since)
            found = [entry for entry in found
                     if entry[0] in changed and (relpath, str(entry[0])) not in taken]
        elif (wanted and unit not in wanted) or unit in drawn:
            continue
        for number, kind, text in found:
            pool[kind].setdefault(group, []).append(f"{relpath}:{number}")
            texts[f"{relpath}:{number}"] = (unit, kind, text)
    if not texts:
        sys.exit("draw: no units left to draw")
    for kind in pool:
        sizes = {unit: len(entries) for unit, entries in pool[kind].items()}
        print(f"draw: {kind} candidates " +
              " ".join(f"{unit}={size}" for unit, size in sorted(sizes.items())))

    # Draw each unit's share of both kinds
    picks = []
    for index, kind in enumerate(kinds):
        count = args.count // 2 + (args.count % 2 if index == 0 else 0)
        if args.replace:
            count = 1
            pool[kind] = {unit: [key for key in keys if tuple(key.split(":")) not in taken]
                          for unit, keys in pool[kind].items()}
        sizes = {unit: len(entries) for unit, entries in pool[kind].items()}

        # Share an added draw over every unit, so a new unit gets its part of the count
        if args.append and not args.replace and not args.since:
            sizes = every[kind]
        for unit, share in sorted(shares(sizes, count).items()):
            if unit in pool[kind]:
                picks += shuf(pool[kind][unit], share, args.seed)

    # Plant one fault on each line
    rows = list(existing)
    order = sorted(picks, key=lambda key: (texts[key][0], texts[key][1], key.split(":")[0],
                                           int(key.split(":")[1])))
    for key in order:
        unit, kind, text = texts[key]
        relpath, number = key.split(":")
        row_number = max(int(row[0][1:]) for row in rows) if rows else 0
        operator, new = mutate(text, row_number)
        rows.append([f"m{row_number + 1:02d}", unit, relpath, number, kind, operator,
                     text.strip(), new.strip(), default_test(unit, relpath), ""])
        print(f"draw: m{row_number + 1:02d} {relpath}:{number} {kind} {operator}")

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"draw: wrote {len(rows) - len(existing)} rows to {os.path.relpath(args.out, ROOT)}")


if __name__ == "__main__":
    main()
