#!/usr/bin/env python3

import argparse
import fnmatch
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
SEED = "lancers-lsu-mutants"
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status")

# UNITS
# name: file patterns, control rows, data rows
UNITS = {
    "wrappers": (("rtl/lcr_ecc_enc.sv", "rtl/lcr_ecc_dec.sv", "rtl/lcr_sram_1p.sv"), 2, 2),
    "dtlb": (("rtl/lcr_dtlb.sv", "rtl/lcr_dtlb_walk.sv", "rtl/lcr_pmp.sv", "rtl/lcr_pma.sv"), 3, 2),
    "dcache": (("rtl/lcr_dc*.sv",), 3, 3),
    "lq": (("rtl/lcr_lq*.sv", "rtl/lcr_replay.sv", "rtl/lcr_fault.sv"), 2, 3),
    "sq": (("rtl/lcr_sq*.sv", "rtl/lcr_csb*.sv"), 3, 2),
    "pipes": (("rtl/lcr_issue.sv", "rtl/lcr_agu.sv", "rtl/lcr_ldpipe.sv", "rtl/lcr_stpipe.sv"), 2, 3),
    "atomics": (("rtl/lcr_amo.sv", "rtl/lcr_dc_amo.sv"), 1, 1),
    "vseq": (("rtl/lcr_vseq*.sv",), 2, 2),
}

# CATCHING TESTS
# First matching pattern wins. A line that only the ASAP7 build compiles goes to the ASAP7 variant.
TESTS = (
    ("rtl/lcr_ecc_*.sv", "ecc_codec"),
    ("rtl/lcr_sram_1p.sv", "sram_1p"),
    ("rtl/lcr_dtlb*.sv", "dtlb_unit"),
    ("rtl/lcr_pm[pa].sv", "pmp_unit"),
    ("rtl/lcr_sq*.sv", "sq_csb_unit"),
    ("rtl/lcr_csb*.sv", "sq_csb_unit"),
    ("rtl/lcr_amo.sv", "top_amo_faults"),
    ("rtl/lcr_dc_amo.sv", "top_random"),
    ("rtl/lcr_vseq*.sv", "top_vec_random"),
    ("rtl/*.sv", "top_random"),
)
ASAP7_TESTS = {"sram_1p": "sram_1p_asap7"}

# OPERATORS
# Each is a pattern and its replacement, applied to the first match outside a bit select or
# cast width (the index one applies inside), because a match there would mostly break the
# widths. Besides these, a plain copy of a signal can be inverted and an if condition forced
# either way.
OPERAND = r"([\w)\]}']\s*)"
OPERATORS = (
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!=", False),
    ("ne_to_eq", r"!=(?!=)", "==", False),
    ("and_to_or", r"&&", "||", False),
    ("or_to_and", r"\|\|", "&&", False),
    ("bitor_to_bitand", OPERAND + r"\|(?![|])", r"\1&", False),
    ("bitand_to_bitor", OPERAND + r"&(?![&])", r"\1|", False),
    ("xor_to_or", OPERAND + r"\^(?![~])", r"\1|", False),
    ("add_to_sub", OPERAND + r"\+(?![+:=])", r"\1-", False),
    ("sub_to_add", OPERAND + r"-(?![-:=>])", r"\1+", False),
    ("lt_to_le", OPERAND + r"<(?![<=])", r"\1<=", False),
    ("gt_to_ge", OPERAND + r">(?![>=])", r"\1>=", False),
    ("drop_not", r"!(?!=)", "", False),
    ("drop_invert", r"(?<!\^)~(?![&|^])", "", False),
    ("one_to_zero", r"1'b1(?![01_])", "1'b0", False),
    ("zero_to_one", r"1'b0(?![01_])", "1'b1", False),
    ("drop_plus_one", r"\s*\+\s*1(?![\w'.])", "", True),
)

# ELIGIBLE LINES
# A statement line is an assignment, an if or case condition, or a return, together with the
# lines it continues over. Declarations, port lists, instances, process headers, loop headers,
# labels, begin/end lines, generate blocks (a named begin), preprocessor lines, assertions and
# code under `ifndef LCR_SYNTHESIS are skipped, and so is a line whose names are all upper
# case, because it is settled at elaboration. A line is control when it is a condition or
# assigns a signal named with one of the words below, and data otherwise.
CONTROL_WORDS = {
    "valid", "ready", "req", "ack", "grant", "state", "enable", "en", "sel", "select", "we", "read",
    "write", "hit", "miss", "stall", "flush", "kill", "busy", "full", "empty", "done", "pending",
    "fire", "retry", "replay", "allow", "allowed", "ok", "match", "error", "fault", "start", "lock",
    "free", "lookup", "consume", "translate", "need", "stale",
}
DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|longint|shortint|localparam|parameter|typedef|genvar|"
    r"input|output|inout|import|var|const|function|task|endfunction|endtask|module|endmodule|struct|"
    r"enum|union|package|endpackage|automatic)\b"
)
SKIP = re.compile(
    r"^\s*(always_ff|always_comb|always_latch|always|initial|final|for|foreach|while|generate|"
    r"endgenerate|\.\w+\s*\()\b|\bassert\b|\bassume\b|\bcover\b|`LCR_|\bbegin\s*:|"
    r"\$(error|fatal|warning|info|display|isunknown)"
)
BLOCK_ONLY = re.compile(r"^(end\w*|begin|else|end\s+else|(end\s+)?else\s+begin)(\s*:\s*\w+)?$")
LABEL = re.compile(r"^(\s*)((?:[\w']+\s*,\s*)*[\w']+\s*:(?!:)\s*)(?=\S)")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([\w.]+(\s*\[[^\]]*\]|\.\w+)*|\{[^}]*\})\s*([|&^+-]?=|<=)(?!=)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|(unique0?\s+|priority\s+)?case[zx]?)\s*\(")
KEYWORD_NAMES = {"assign", "if", "else", "end", "begin", "case", "return", "unique", "default"}


def code_part(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def select_depth(code):
    """Depth of bit selects and cast widths at each character."""
    marks = [0] * (len(code) + 1)
    opened = []
    for index, char in enumerate(code):
        if char == "(":
            opened.append(index)
        elif char == ")" and opened:
            start = opened.pop()
            if code[index + 1 : index + 2] == "'":
                marks[start] += 1
                marks[index + 1] -= 1
    depth, depths = 0, []
    for index, char in enumerate(code):
        depth += marks[index] - (char == "]")
        depths.append(depth)
        depth += char == "["
    return depths


def condition_span(code):
    match = CONDITION.match(code)
    if not match or not match.group(3).startswith("if"):
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return start, index + 1
    return None


def mutations(text):
    code, comment = code_part(text)
    body = LABEL.sub(r"\1", code, count=1) if not CONDITION.match(code) else code
    offset = len(code) - len(body)
    depths = select_depth(code)
    found = []
    for name, pattern, replacement, in_select in OPERATORS:
        for match in re.finditer(pattern, code):
            if match.start() < offset or (not in_select and depths[match.end() - 1] > 0):
                continue
            new = code[: match.start()] + match.expand(replacement) + code[match.end() :]
            found.append((name, new + comment))
            break
    copy = re.match(r"^([^=]*?(?<![|&^+\-<>!=])(?:<=|=)\s*)([\w.]+(?:\[[^\]]*\]|\.\w+)*)(\s*;\s*)$", code)
    if copy and ASSIGNMENT.match(body) and re.search("[a-z]", copy.group(2)):
        found.append(("invert_copy", copy.group(1) + "~" + copy.group(2) + copy.group(3) + comment))
    span = condition_span(code)
    if span:
        for name, value in (("force_false", "(1'b0)"), ("force_true", "(1'b1)")):
            if code[span[0] : span[1]] != value:
                found.append((name, code[: span[0]] + value + code[span[1] :] + comment))
    return [(name, new) for name, new in found if new != text]


def control_target(code):
    code = LABEL.sub(r"\1", code, count=1)
    if CONDITION.match(code):
        return True
    match = ASSIGNMENT.match(code)
    target = match.group(2) if match else ""
    target = re.sub(r"\[[^\]]*\]", "", target)
    return bool(set(re.split(r"[\W_]+", target.lower())) & CONTROL_WORDS)


def eligible_lines(path):
    frames = []  # macro and defined branch of each open `ifdef
    in_ports = False
    continued = None  # class of an assignment that goes on to the next line
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = code_part(text)[0].strip()
        directive = re.match(r"`(ifdef|ifndef|else|endif)\s*(\w*)", code)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                frames.append((macro, kind == "ifdef"))
            elif kind == "else" and frames:
                frames[-1] = (frames[-1][0], not frames[-1][1])
            elif kind == "endif" and frames:
                frames.pop()
            continue
        if ("LCR_SYNTHESIS", False) in frames:
            continue
        if re.match(r"module\b", code):
            in_ports = True
        if in_ports:
            in_ports = not code.startswith(");")
            continue
        if not code or code.startswith("`") or DECLARATION.match(code) or "\t" in text:
            continued = None
            continue

        statement = LABEL.sub("", code, count=1)
        if continued is not None:
            kind = continued
        elif ASSIGNMENT.match(statement) or CONDITION.match(code) or code.startswith("return "):
            kind = "control" if control_target(code) else "data"
        else:
            continue
        assignment = continued is not None or not CONDITION.match(code)
        continued = kind if assignment and not code.endswith(";") else None

        if SKIP.search(code) or BLOCK_ONLY.match(statement):
            continue
        names = set(re.findall(r"(?<![$\w'])[A-Za-z_]\w*", re.sub(r"\bbegin\s*:\s*\w+$", "", code)))
        if all(name.upper() == name for name in names - KEYWORD_NAMES):
            continue
        yield number, text, kind, ("LCR_ASAP7", True) in frames


# DRAW
def seeded_source(key, directory):
    path = pathlib.Path(directory) / (hashlib.sha256(key.encode()).hexdigest()[:16] + ".bin")
    with path.open("wb") as stream:
        for counter in range(8192):
            stream.write(hashlib.sha256(f"{key}/{counter}".encode()).digest())
    return path


def shuffled(items, key, directory):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={seeded_source(key, directory)}"],
        input="".join(f"{item}\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def unit_files(unit):
    patterns = UNITS[unit][0]
    tracked = subprocess.run(["git", "ls-files", "rtl"], capture_output=True, text=True, check=True).stdout.split()
    present = sorted(str(path) for path in pathlib.Path("rtl").glob("*.sv"))
    files = [path for path in tracked if any(fnmatch.fnmatch(path, pattern) for pattern in patterns)]
    untracked = [path for path in present if path not in tracked and any(fnmatch.fnmatch(path, p) for p in patterns)]
    changed = subprocess.run(["git", "diff", "--name-only", "HEAD", "--", *files], capture_output=True, text=True,
                             check=True).stdout.split() if files else []
    return sorted(files), untracked + changed


def catching_test(path, asap7):
    test = next(test for pattern, test in TESTS if fnmatch.fnmatch(path, pattern))
    if asap7:
        return ASAP7_TESTS.get(test)
    return test


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def draw(unit, rows, directory):
    _, control_count, data_count = UNITS[unit]
    files, dirty = unit_files(unit)
    if not files or dirty:
        return None, f"{unit}: not drawn, files not committed or changed: {' '.join(dirty) or 'none tracked'}"
    taken = {(row["file"], row["line"]) for row in rows}
    present = [row for row in rows if row["unit"] == unit]
    wanted = {"control": control_count, "data": data_count}
    for row in present:
        wanted[row["class"]] -= 1
    if max(wanted.values()) <= 0:
        return [], f"{unit}: share already drawn"

    # Candidates by class
    candidates = {"control": {}, "data": {}}
    for path in files:
        for number, text, kind, asap7 in eligible_lines(pathlib.Path(path)):
            test = catching_test(path, asap7)
            options = mutations(text)
            if test and options and (path, str(number)) not in taken:
                candidates[kind][f"{path}:{number}"] = (text, test, options)

    # The rows already present are part of the seed, so a redraw after a removed row picks afresh.
    drawn = []
    round_key = f"{SEED}/{unit}/{len(present)}"
    for kind in ("control", "data"):
        order = shuffled(sorted(candidates[kind]), f"{round_key}/{kind}", directory)
        if len(order) < wanted[kind]:
            return None, f"{unit}: only {len(order)} {kind} lines for {wanted[kind]} rows"
        for key in order[: max(wanted[kind], 0)]:
            text, test, options = candidates[kind][key]
            names = [name for name, _ in options]
            pick = shuffled(names, f"{round_key}/{key}", directory)[0]
            path, number = key.rsplit(":", 1)
            drawn.append((unit, path, number, kind, pick, text, dict(options)[pick], test))
    return drawn, f"{unit}: drew {len(drawn)} of {control_count + data_count} rows from {len(files)} files"


def draw_file(path, count, rows, directory):
    """Extra rows on the lines of one file that its unit's share did not cover, half of them control."""
    unit = next((name for name, (patterns, _, _) in UNITS.items()
                 if any(fnmatch.fnmatch(path, pattern) for pattern in patterns)), None)
    if unit is None:
        return None, f"{path}: no unit"
    files, dirty = unit_files(unit)
    if path not in files or path in dirty:
        return None, f"{path}: not drawn, file not committed or changed"
    taken = {(row["file"], row["line"]) for row in rows}
    present = [row for row in rows if row["file"] == path]
    wanted = {"control": (count + 1) // 2, "data": count // 2}
    candidates = {"control": {}, "data": {}}
    for number, text, kind, asap7 in eligible_lines(pathlib.Path(path)):
        test = catching_test(path, asap7)
        options = mutations(text)
        if test and options and (path, str(number)) not in taken:
            candidates[kind][f"{path}:{number}"] = (text, test, options)
    drawn = []
    round_key = f"{SEED}/{path}/{len(present)}"
    for kind in ("control", "data"):
        order = shuffled(sorted(candidates[kind]), f"{round_key}/{kind}", directory)
        if len(order) < wanted[kind]:
            return None, f"{path}: only {len(order)} {kind} lines for {wanted[kind]} rows"
        for key in order[: wanted[kind]]:
            text, test, options = candidates[kind][key]
            names = [name for name, _ in options]
            pick = shuffled(names, f"{round_key}/{key}", directory)[0]
            _, number = key.rsplit(":", 1)
            drawn.append((unit, path, number, kind, pick, text, dict(options)[pick], test))
    return drawn, f"{path}: drew {len(drawn)} rows"


def main():
    parser = argparse.ArgumentParser(description="Append drawn RTL mutants to the mutant table.")
    parser.add_argument("--unit", choices=sorted(UNITS), help="draw this unit only")
    parser.add_argument("--file", help="draw extra rows from this file, added after its unit's share")
    parser.add_argument("--rows", type=int, default=3, help="rows to draw with --file")
    args = parser.parse_args()

    root = subprocess.run(["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True,
                          cwd=pathlib.Path(__file__).resolve().parent, check=True).stdout.strip()
    os.chdir(root)

    rows = read_table()
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    units = [args.unit] if args.unit else [unit for unit in UNITS if not any(row["unit"] == unit for row in rows)]
    if args.file:
        units = []
    added = []
    status = 0
    with tempfile.TemporaryDirectory() as directory:
        if args.file:
            drawn, message = draw_file(args.file, args.rows, rows, directory)
            print(message)
            status = 1 if drawn is None else 0
            for unit_name, path, number, kind, operator, old, new, test in drawn or []:
                row = (f"m{next_id:02d}", unit_name, path, number, kind, operator, old, new, test, "")
                added.append(dict(zip(COLUMNS, row)))
                next_id += 1
        for unit in units:
            drawn, message = draw(unit, rows + added, directory)
            print(message)
            if drawn is None and args.unit:
                status = 1
            for unit_name, path, number, kind, operator, old, new, test in drawn or []:
                row = (f"m{next_id:02d}", unit_name, path, number, kind, operator, old, new, test, "")
                added.append(dict(zip(COLUMNS, row)))
                next_id += 1

    if added:
        if not TABLE.exists():
            TABLE.parent.mkdir(parents=True, exist_ok=True)
            TABLE.write_text(
                "# Deliberate test bugs. scripts/mutants_run.sh applies each row to a copy of rtl/, never to the\n"
                "# product. Rows are only appended, and one leaves only when it does not build or its line is gone.\n"
                "# " + "\t".join(COLUMNS) + "\n"
            )
        with TABLE.open("a") as table:
            for row in added:
                table.write("\t".join(row[column] for column in COLUMNS) + "\n")
                print("\t".join(row[column] for column in ("id", "unit", "file", "line", "class", "operator", "test")))
    return status


if __name__ == "__main__":
    sys.exit(main())
