"""Mutant table helper for draw.sh and run.sh.

  mutants.py candidates TABLE          code lines that an operator of the list fits
  mutants.py rows TABLE DRAWN          appends the drawn lines to the table as rows
  mutants.py show TABLE [UNIT..]       rows as id, unit, test and waiver
  mutants.py apply TABLE ID TREE       changes the row's line in the copy TREE
"""

import os
import re
import subprocess
import sys

# Operators in a fixed order: name, pattern of the old text, new text
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("lt", r"(?<![<])<(?![<=])", "<="),
    ("ge", r">=", ">"),
    ("gt", r"(?<![-=>])>(?![>=])", ">="),
    ("plus1", r"\+ 1\b(?!')", "- 1"),
    ("minus1", r"(?<![-])- 1\b(?!')", "+ 1"),
    ("true", r"1'b1", "1'b0"),
    ("false", r"1'b0", "1'b1"),
    ("not", r"~(?![&|^])", ""),
    ("lnot", r"!(?!=)", ""),
    ("bitand", r"(?<![&])&(?![&=])", "|"),
    ("bitor", r"(?<![|])\|(?![|=])", "&"),
    ("const", r"\b([2-9]|[1-9][0-9]+)'([dh])([0-9a-fA-F]+)\b", None),
]

CONTROL = re.compile(
    r"\b(if|case|casez|unique|priority)\b|state|valid|ready|credit|enable|_en\b|_en_|"
    r"grant|full|empty|busy|stall|hold|done|pending|\?"
)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
    r"import|module|endmodule|package|endpackage|function|endfunction|task|endtask|genvar|"
    r"`include|`define|`ifdef|`ifndef|`else|`endif|struct|enum|union)\b"
)
CHECK = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display|warning|info)")

HEADER = """\
# Deliberate test bugs: one-line RTL faults that dv/mutants/run.sh applies to a copy
# of the tree under build/mutants/<id>/, never to the working tree.
# Drawn by dv/mutants/draw.sh (shuf --random-source=rtl/common/hyd_pkg.sv); later
# draws only add rows. A row leaves the table only when it no longer builds or its
# line is gone. A survivor gets a new test, or a reason in the waiver column (two
# waivers at most).
# test: unit:<unit> runs make test-unit-<unit> (dv/unit/run.sh), top:<test>[:<build>[:<seed>]] runs
# one top-level test (array build and the seed of the test list by default).
id\tunit\tclass\tfile\tline\told\tnew\ttest\twaiver
"""
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]


def read_rows(table):
    rows = []
    if not os.path.exists(table):
        return rows
    for text in open(table):
        if text.startswith("#") or text.startswith("id\t") or not text.strip():
            continue
        fields = text.rstrip("\n").split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def rtl_files():
    """RTL sources. Packages are left out because the testbench imports them too, and
    the macros' simulation models because they are no design."""
    for root, dirs, files in os.walk("rtl"):
        dirs[:] = sorted(folder for folder in dirs if folder != "macros")
        for name in sorted(files):
            if name.endswith(".sv") and not name.endswith("_pkg.sv"):
                yield os.path.join(root, name)


def code_lines(path):
    """Code lines of one file, without comments, declarations and checks."""
    lines = open(path).read().split("\n")
    if any("Generated" in line or "Do not edit" in line for line in lines[:3]):
        return
    in_block_comment = False
    skip_depth = 0
    for number, text in enumerate(lines, start=1):
        code = text.split("//", 1)[0]
        stripped = code.strip()
        if in_block_comment:
            in_block_comment = "*/" not in code
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in code
            continue

        # Assertions behind `ifndef SYNTHESIS are no logic to mutate.
        if skip_depth:
            if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip_depth = 1
            continue

        if not stripped or "\t" in text or DECLARATION.match(code) or CHECK.search(code):
            continue
        yield number, code


def candidates(table):
    used = {(row["file"], row["line"]) for row in read_rows(table)}
    for path in rtl_files():
        unit = path.split("/")[1]
        for number, code in code_lines(path) or []:
            if (path, str(number)) in used:
                continue
            names = [name for name, pattern, _ in OPERATORS if re.search(pattern, code)]
            if names:
                kind = "control" if CONTROL.search(code) else "other"
                print(f"{kind}\t{unit}\t{path}\t{number}\t{','.join(names)}")


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2), match.group(3)
    value = int(digits, 16 if base == "h" else 10) ^ 1
    return f"{width}'{base}{value:x}" if base == "h" else f"{width}'{base}{value}"


def mutate(text, name):
    pattern, replacement = {name: (pattern, new) for name, pattern, new in OPERATORS}[name]
    if name == "const":
        return re.sub(pattern, flip_constant, text, count=1)
    return re.sub(pattern, lambda match: replacement, text, count=1)


def add_rows(table, drawn):
    """The operator of a row is picked by the checksum of its file and line."""
    rows = read_rows(table)
    last = max([int(row["id"][1:]) for row in rows] or [0])
    if not os.path.exists(table):
        with open(table, "w") as out:
            out.write(HEADER)
    added = []
    for entry in open(drawn):
        kind, unit, path, number, names = entry.rstrip("\n").split("\t")
        names = names.split(",")
        checksum = subprocess.run(["cksum"], input=f"{path}:{number}", capture_output=True,
                                  text=True, check=True).stdout.split()[0]
        name = names[int(checksum) % len(names)]
        old = open(path).read().split("\n")[int(number) - 1].strip()
        new = mutate(old, name)
        if new == old:
            sys.exit(f"mutants.py: operator {name} leaves {path}:{number} unchanged")
        test = f"unit:{unit}" if os.path.exists(f"dv/unit/{unit}/run.sh") else "top:random_traffic"
        last += 1
        added.append("\t".join([f"m{last:02d}", unit, kind, path, number, old, new, test, ""]))
    with open(table, "a") as out:
        for row in added:
            out.write(row + "\n")
    print(f"mutants.py: added {len(added)} rows to {table}")


def show(table, units):
    for row in read_rows(table):
        if not units or row["unit"] in units:
            print("\t".join([row["id"], row["unit"], row["test"], row["waiver"] or "-"]))


def apply(table, row_id, tree):
    """Finds the row's line in the copy, moved or not, and changes it."""
    row = next((row for row in read_rows(table) if row["id"] == row_id), None)
    if row is None:
        sys.exit(f"no row {row_id}")
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        print(f"gone: {row['file']} does not exist")
        sys.exit(3)
    lines = open(path).read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            print(f"gone: {row['file']} no longer holds the line")
            sys.exit(3)
        number = min(matches, key=lambda match: abs(match - number))
        print(f"moved: line {row['line']} is now line {number}")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as out:
        out.write("\n".join(lines))
    print(f"applied: {row['file']}:{number}: {row['old']}  ->  {row['new']}")


if __name__ == "__main__":
    mode = sys.argv[1]
    if mode == "candidates":
        candidates(sys.argv[2])
    elif mode == "rows":
        add_rows(sys.argv[2], sys.argv[3])
    elif mode == "show":
        show(sys.argv[2], sys.argv[3:])
    elif mode == "apply":
        apply(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        sys.exit(__doc__)
