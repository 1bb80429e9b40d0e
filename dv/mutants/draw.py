#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults of a unit into the mutant table
# ============================================================================
"""Draw N one-line faults in the RTL of one unit and append them to mutants.tsv.

Lines are picked with shuf from a fixed random stream, so a draw repeats.
Half the lines (rounded up) come from control logic, the rest from data
logic. The fault of each line is chosen from a fixed list of operators.
Lines already in the table are never drawn again, and rows are only added.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = ["id", "unit", "file", "line", "old", "new", "test"]

# Lines that declare rather than compute
SKIP = re.compile(
    r"^\s*(module|endmodule|import|typedef|localparam|parameter|input|output|"
    r"inout|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|"
    r"endtask|interface|endinterface|package|endpackage|modport|generate|"
    r"endgenerate|assert|assume|cover|property|endproperty|bind|`|\.|\)|#|"
    r"\$)")

CONTROL = re.compile(
    r"\b(if|case|casez|unique|priority)\b|"
    r"^\s*(assign\s+)?\w*(state|valid|ready|_en|enable|stall|full|empty|busy|grant|req|"
    r"ack|start|done|accept|pop|push|load|kill)\w*(\[[^]]*\])?\s*(<=|=)[^=]",
    re.IGNORECASE)


def find_closing(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def operand_end(text, start):
    """End of the operand that starts at text[start], or -1."""
    index = start
    while index < len(text) and text[index] in "!~":
        index += 1
    if index < len(text) and text[index] == "(":
        close = find_closing(text, index)
        return close + 1 if close > 0 else -1
    match = re.match(r"[\w.$']+(\[[^]]*\])*", text[index:])
    return index + match.end() if match else -1


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
# Each returns a list of candidate new code strings for one line.

def op_invert_condition(code, states):
    results = []
    for match in re.finditer(r"\bif\s*\(", code):
        open_index = match.end() - 1
        close = find_closing(code, open_index)
        if close > 0:
            inner = code[open_index + 1:close]
            results.append(code[:open_index + 1] + f"!({inner})" + code[close:])
    return results


def substitute_each(code, pattern, replace):
    return [code[:m.start()] + replace(m) + code[m.end():]
            for m in re.finditer(pattern, code)]


def op_swap_equality(code, states):
    return substitute_each(code, r"(?<![=!<>])(==|!=)(?!=)",
                           lambda m: "!=" if m.group(1) == "==" else "==")


def op_swap_and_or(code, states):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return substitute_each(code, r"(?<=\s)(&&|\|\||&|\|)(?=\s)",
                           lambda m: swap[m.group(1)])


def op_swap_add_sub(code, states):
    return substitute_each(code, r"(?<=\s)(\+|-)(?=\s)",
                           lambda m: "-" if m.group(1) == "+" else "+")


def op_shift_compare(code, states):
    results = substitute_each(code, r"(?<=\s)(>=|>)(?=\s)",
                              lambda m: ">" if m.group(1) == ">=" else ">=")
    # Inside a condition only, where <= cannot be an assignment
    for match in re.finditer(r"\bif\s*\(", code):
        close = find_closing(code, match.end() - 1)
        for inner in re.finditer(r"(?<=\s)(<=|<)(?=\s)", code[:close]):
            if inner.start() > match.end():
                new = "<" if inner.group(1) == "<=" else "<="
                results.append(code[:inner.start()] + new + code[inner.end():])
    return results


def op_off_by_one(code, states):
    results = []
    for match in re.finditer(r"(?<![\w'.])(\d+'[sS]?[dD])?(\d+)(?![\w'.])", code):
        value = int(match.group(2))
        prefix = match.group(1) or ""
        results.append(code[:match.start()] + prefix + str(value + 1) + code[match.end():])
    return results


def op_flip_bit(code, states):
    flip = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    return substitute_each(code, r"1'b[01]|(?<![\w'])'[01](?!\w)",
                           lambda m: flip[m.group(0)])


def op_swap_state(code, states):
    results = []
    for match in re.finditer(r"\b[A-Za-z_]\w*\b", code):
        members = states.get(match.group(0))
        if members:
            position = members.index(match.group(0))
            other = members[(position + 1) % len(members)]
            results.append(code[:match.start()] + other + code[match.end():])
    return results


def op_drop_term(code, states):
    results = []
    for match in re.finditer(r"\s&&\s+", code):
        end = operand_end(code, match.end())
        if end > 0:
            results.append(code[:match.start()] + code[end:])
    return results


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-equality", op_swap_equality),
    ("swap-and-or", op_swap_and_or),
    ("swap-add-sub", op_swap_add_sub),
    ("shift-compare", op_shift_compare),
    ("off-by-one", op_off_by_one),
    ("flip-bit", op_flip_bit),
    ("swap-state", op_swap_state),
    ("drop-term", op_drop_term),
]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda m: "\t" if m.group(1) == "t" else m.group(1), text)


def read_table(path=TABLE):
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != HEADER:
        sys.exit(f"{path}: header must be {' '.join(HEADER)}")
    rows = []
    for line in lines[1:]:
        if line.strip():
            row = dict(zip(HEADER, line.split("\t")))
            row["old"] = unescape(row["old"])
            row["new"] = unescape(row["new"])
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------

def state_enums(files):
    """Map each member of an enum whose type name holds 'state' to its members."""
    states = {}
    for path in files:
        text = re.sub(r"//.*", "", path.read_text())
        for body, name in re.findall(r"enum\b[^{]*\{([^}]*)\}\s*(\w+)", text):
            if "state" in name.lower():
                members = [m.split("=")[0].strip() for m in body.split(",")]
                members = [m for m in members if m]
                for member in members:
                    states[member] = members
    return states


def random_stream(seed, path):
    with open(path, "wb") as out:
        for block in range(8192):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(keys, seed, workdir):
    source = workdir / "random.bin"
    listing = workdir / "keys.txt"
    random_stream(seed, source)
    listing.write_text("".join(f"{key}\n" for key in keys))
    output = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True).stdout
    return output.split()


def pick(options, seed):
    digest = hashlib.sha256(seed.encode()).digest()
    return options[int.from_bytes(digest[:8], "big") % len(options)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", required=True, help="folder under rtl/")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must kill them")
    parser.add_argument("--files", default="*.sv",
                        help="file pattern inside the folder, for a unit that shares one")
    parser.add_argument("--name", help="unit name in the table, the folder by default")
    args = parser.parse_args()
    unit = args.name or args.unit

    unit_dir = ROOT / "rtl" / args.unit
    files = sorted(p for p in unit_dir.glob(args.files)
                   if not re.search(r"_(chk|bind)\.sv$", p.name))
    if not files:
        sys.exit(f"no RTL files in {unit_dir}")
    tests, errors = run_tests.parse_lists(ROOT)
    if args.test not in tests:
        sys.exit(f"test {args.test} is not in any tests.list")

    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    states = state_enums(files + [ROOT / "rtl" / "pkg" / "hsm_pkg.sv"])

    # Candidate lines
    candidates = {}
    for path in files:
        relative = str(path.relative_to(ROOT))
        in_block_comment = False
        in_declaration = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code, _, comment = text.partition("//")
            if in_declaration or re.match(r"\s*(typedef|localparam|parameter)\b", code):
                in_declaration = ";" not in code
                continue
            if in_block_comment:
                in_block_comment = "*/" not in text
                continue
            if "/*" in code:
                in_block_comment = "*/" not in code.split("/*", 1)[1]
                continue
            # Reset branches are left alone, every test kills them at once
            if (not code.strip() or SKIP.match(code) or "rst_n" in code
                    or (relative, number) in taken):
                continue
            faults = [(name, new) for name, op in OPERATORS for new in op(code, states)]
            if faults:
                uses_state = any(w in states for w in re.findall(r"\w+", code))
                kind = "control" if CONTROL.search(code) or uses_state else "data"
                candidates[f"{relative}:{number}"] = (kind, text, code, faults)

    # Pick lines with shuf, half from control logic
    unit_rows = sum(1 for r in rows if r["unit"] == unit)
    seed = f"{unit}:{unit_rows}"
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    chosen = []
    with tempfile.TemporaryDirectory() as workdir:
        for kind in ("control", "data"):
            keys = [k for k, v in candidates.items() if v[0] == kind]
            order = shuffled(keys, f"{seed}:{kind}", Path(workdir)) if keys else []
            chosen += order[:want[kind]]
            if len(order) < want[kind]:
                print(f"only {len(order)} {kind} lines left in {unit}")

    # Faults
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    with open(TABLE, "a") as table:
        for key in chosen:
            kind, text, code, faults = candidates[key]
            name, new_code = pick(faults, f"{seed}:{key}")
            new_text = new_code + text[len(code):]
            file, number = key.rsplit(":", 1)
            row = [f"m{next_id:03d}", unit, file, number,
                   escape(text), escape(new_text), args.test]
            table.write("\t".join(row) + "\n")
            print(f"m{next_id:03d} {kind:7} {name:16} {key}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
