#!/usr/bin/env python3
"""Draw one-line faults in the decision logic of a unit and append them to the mutant table.

usage: draw.py UNIT COUNT SEED TEST
       draw.py --plan ROWS

Candidate lines hold a comparison, a logic or arithmetic operator, or a constant in a state
update, outside reset branches, declarations, loop headers, index selects, replication counts and
sums of constants. shuf draws COUNT of them with a random source made from SEED, and the first
operator of the list that matches a drawn line is applied to it. Lines already in the table are
not drawn again, and rows are only ever appended. --plan shares ROWS out among the units by their
number of candidate lines.
"""
import os
import re
import subprocess
import sys

TABLE = os.environ.get("MUTANT_TABLE", "dv/mutants/mutants.tsv")

UNITS = {
    "intake": ["rtl/mpc_intake.v"],
    "layer_queue": ["rtl/mpc_layer_queue.v"],
    "playback": ["rtl/mpc_playback.v"],
    "estimator": ["rtl/mpc_estimator.v", "rtl/mpc_estimator_stage.v", "rtl/mpc_estimator_bias.v"],
    "thermal": ["rtl/mpc_thermal.v", "rtl/mpc_thermal_stage.v"],
    "admission": ["rtl/mpc_admission.v"],
    "owed": ["rtl/mpc_owed.v"],
    "wake": ["rtl/mpc_wake.v"],
    "trip": ["rtl/mpc_trip.v"],
    "regs": ["rtl/mpc_regs.v"],
    "shadow": ["rtl/mpc_shadow.v"],
    "log": ["rtl/mpc_log.v"],
}

# fixed operator list: (name, kind, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", "compare", r"==", "!="),
    ("ne-to-eq", "compare", r"!=", "=="),
    ("ge-to-gt", "compare", r">=", ">"),
    ("le-to-lt", "compare", r"<=", "<"),
    ("lt-to-le", "compare", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", "compare", r"(?<![->])>(?![>=])", ">="),
    ("and-to-or", "logic", r"&&", "||"),
    ("or-to-and", "logic", r"\|\|", "&&"),
    ("not-dropped", "logic", r"!(?!=)", ""),
    ("plus-to-minus", "arith", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", "arith", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", "logic", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", "logic", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", "logic", r"(?<![~])\^(?![~])", "~^"),
    ("invert-dropped", "logic", r"~(?![&|^])", ""),
    ("one-to-zero", "state", r"1'b1", "1'b0"),
    ("zero-to-one", "state", r"1'b0", "1'b1"),
]

DECLARATIONS = re.compile(r"\s*(input|output|inout|reg|wire|integer|genvar|localparam|parameter|"
                          r"function|task|module|`)\b")
CONSTANT = re.compile(r"^([A-Z][A-Z0-9_]*|\d+|\d*'[bdhBDH][0-9a-fA-F_xz]+)$")
KEYWORDS = {"begin", "end", "if", "else", "case", "endcase", "default", "assign", "always",
            "posedge", "negedge", "or", "for", "generate", "endgenerate", "wire", "reg"}


def mask(text, start, end):
    return text[:start] + " " * (end - start) + text[end:]


def mask_selects(code):
    # index and part selects, nested ones too
    while True:
        match = re.search(r"\[[^\[\]]*\]", code)
        if not match:
            return code
        code = mask(code, match.start(), match.end())


def mask_replication_counts(code):
    # the count of {COUNT{...}} is a width
    out = code
    for match in re.finditer(r"\{", code):
        depth = 0
        for index in range(match.end(), len(code)):
            char = code[index]
            if char in "({":
                if char == "{" and depth == 0:
                    out = mask(out, match.end(), index)
                    break
                depth += 1
            elif char in ")":
                depth -= 1
                if depth < 0:
                    break
            elif char in "},;":
                if depth == 0:
                    break
    return out


def operand(code, start, step, constants):
    """The token next to an operator, looking through parentheses and spaces."""
    index = start
    while 0 <= index < len(code) and code[index] in " ()":
        index += step
    token = ""
    while 0 <= index < len(code) and re.match(r"[\w']", code[index]):
        token = code[index] + token if step < 0 else token + code[index]
        index += step
    return token, token == "" or bool(CONSTANT.match(token)) or token in constants


def mask_assignments(code):
    """Blanks each assignment operator outside parentheses and its target. Returns the masked
    text and the position after the last assignment operator, or 0."""
    depth = 0
    last = 0
    out = code
    for index, char in enumerate(code):
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif char == "=" and depth == 0:
            before = code[index - 1] if index else ""
            after = code[index + 1] if index + 1 < len(code) else ""
            if after == "=" or before in "=!>":
                continue
            op_start = index - 1 if before == "<" else index
            target = op_start
            while target > 0:
                if code[target - 1] == "}":
                    target = code.rindex("{", 0, target - 1)
                    continue
                word = re.search(r"[\w.]+\s*$|\s+$", code[:target])
                if not word or word.group(0).strip() in KEYWORDS:
                    break
                target = word.start()
            out = mask(out, target, index + 1)
            last = index + 1
    return out, last


def constant_compare(masked, constants):
    for match in re.finditer(r"==|!=|>=|<=|(?<![<])<(?![<=])|(?<![->])>(?![>=])", masked):
        _, left_const = operand(masked, match.start() - 1, -1, constants)
        _, right_const = operand(masked, match.end(), 1, constants)
        if left_const and right_const:
            return True
    return False


def in_concatenation(code, position):
    """True inside braces that join more than one item, as in a zero extension."""
    depth = 0
    for index in range(position - 1, -1, -1):
        char = code[index]
        if char in ")}":
            depth += 1
        elif char in "({":
            if depth > 0:
                depth -= 1
                continue
            if char == "{" and has_comma(code, index):
                return True
    return False


def has_comma(code, start):
    depth = 0
    for index in range(start + 1, len(code)):
        char = code[index]
        if char in "({":
            depth += 1
        elif char in ")}":
            if depth == 0:
                return False
            depth -= 1
        elif char == "," and depth == 0:
            return True
    return False


def reset_lines(lines):
    """Numbers of the lines inside a reset branch."""
    inside = set()
    depth = None
    pending = False
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if depth is None and not pending:
            if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
                inside.add(number)
                rest = re.split(r"\bif\s*\(\s*!\s*rst_n\s*\)", code, maxsplit=1)[1]
                # a reset statement on the same line ends the branch there
                if re.match(r"\s*begin\b", rest):
                    depth = 1
                elif not rest.strip():
                    pending = True
            continue
        if pending:
            inside.add(number)
            if re.match(r"\s*begin\b", code):
                depth = 1
            elif code.strip().endswith(";"):
                pending = False
            continue
        # the line that closes the branch, as in "end else begin", is outside it
        for token in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if token == "begin" else -1
            if depth == 0:
                break
        if depth == 0:
            depth = None
        else:
            inside.add(number)
    return inside


def candidates(path):
    rows = []
    with open(path) as handle:
        lines = handle.read().splitlines()
    text = "\n".join(lines)
    constants = set(re.findall(r"\b(?:genvar|integer)\s+(\w+)", text))
    constants |= set(re.findall(r"\bfor\s*\(\s*(\w+)\s*=", text))
    skip = reset_lines(lines)
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0]
        stripped = code.strip()
        if not stripped or number in skip:
            continue
        if DECLARATIONS.match(code) and "=" not in code.replace("<=", "").replace(">=", ""):
            continue
        if re.match(r"\s*(localparam|parameter|function|module|`)", code):
            continue
        if re.match(r"\s*for\s*\(", code):
            continue
        # assignment operators are no operators, and what stands before them is no operand
        masked, body_start = mask_assignments(mask_selects(code))
        masked = mask_replication_counts(masked)
        # conditions on genvars only select what is generated
        if re.match(r"\s*(end\s+else\s+)?if\s*\(", code):
            names = [name for name in re.findall(r"\b[A-Za-z_]\w*\b", masked)
                     if name not in KEYWORDS]
            if all(CONSTANT.match(name) or name in constants for name in names):
                continue
        # build options and lint sinks
        if constant_compare(masked, constants) or re.match(r"\s*(wire|assign)\b[^=]*unused", code):
            continue
        whole_constant = re.fullmatch(r"[\s,;{}()]*\w*\s*\{*\s*1'b[01]\s*[},;\s]*",
                                      masked[body_start:])
        tie_off = whole_constant and (re.match(r"\s*(assign|wire)\b", code) or body_start == 0)
        for name, kind, pattern, replacement in OPERATORS:
            hit = None
            for match in re.finditer(pattern, masked):
                if kind in ("compare", "arith") or name in ("and-to-or", "or-to-and",
                                                            "bitand-to-bitor", "bitor-to-bitand"):
                    _, left_const = operand(masked, match.start() - 1, -1, constants)
                    _, right_const = operand(masked, match.end(), 1, constants)
                    if left_const and right_const:
                        continue
                if kind == "state" and (tie_off or in_concatenation(masked, match.start()) or
                                        has_comma(masked[body_start:], -1)):
                    continue
                hit = match
                break
            if hit:
                new = code[:hit.start()] + replacement + code[hit.end():]
                rows.append((path, number, kind, name, line, new))
                break
    return rows


def shuf(lines, count, seed):
    if count <= 0 or not lines:
        return []
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    random_file = f"/tmp/mutant_seed_{os.getpid()}.bin"
    with open(random_file, "wb") as handle:
        handle.write(source)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_file}"],
                                input="\n".join(lines) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.remove(random_file)
    return result.stdout.splitlines()


def table_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")]


def plan(total):
    sizes = {unit: sum(len(candidates(path)) for path in paths if os.path.exists(path))
             for unit, paths in UNITS.items()}
    whole = sum(sizes.values())
    shares = {unit: max(1, total * size // whole) for unit, size in sizes.items()}
    rest = sorted(sizes, key=lambda unit: -(total * sizes[unit] % whole))
    for unit in rest[:max(0, total - sum(shares.values()))]:
        shares[unit] += 1
    for unit in UNITS:
        print(f"{unit}\t{sizes[unit]}\t{shares[unit]}")


def main():
    if sys.argv[1] == "--plan":
        plan(int(sys.argv[2]))
        return
    unit, count, seed, test = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    rows = [row for path in UNITS[unit] for row in candidates(path)]
    existing = table_rows()
    taken = {(row[2], row[7].strip()) for row in existing}
    keyed = {f"{row[0]}:{row[1]}": row for row in rows if (row[0], row[4].strip()) not in taken}
    picked = shuf(list(keyed), count, seed)
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    fresh = not os.path.exists(TABLE) or os.path.getsize(TABLE) == 0
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write("# id\tunit\tfile\tline\tkind\toperator\ttest\told\tnew\n")
        for key in picked:
            path, number, kind, name, old, new = keyed[key]
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t{test}\t"
                         f"{old.strip()}\t{new.strip()}\n")
            print(f"M{next_id:02d}\t{path}:{number}\t{name}\t{old.strip()}")
            next_id += 1


if __name__ == "__main__":
    main()
