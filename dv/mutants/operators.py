#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutant table."""

import glob
import os
import re
import subprocess
import sys

# Fixed operator list: pattern, replacement, name
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!=", "eq-to-ne"),
    (r"!=(?!=)", "==", "ne-to-eq"),
    (r"&&", "||", "and-to-or"),
    (r"\|\|", "&&", "or-to-and"),
    (r"(?<=\s)&(?=\s)", "|", "bitand-to-bitor"),
    (r"(?<=\s)\|(?=\s)", "&", "bitor-to-bitand"),
    (r"1'b1", "1'b0", "one-to-zero"),
    (r"1'b0", "1'b1", "zero-to-one"),
    (r"!(?=[\w(])", "", "drop-not"),
    (r"~(?=[\w(])", "", "drop-invert"),
    (r"\+ 1(?![\d.])", "- 1", "plus-to-minus"),
    (r"(?<=\s)<(?=\s)", "<=", "lt-to-le"),
    (r"(?<=\s)>(?=\s)", ">=", "gt-to-ge"),
]

SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|localparam\b|parameter\b|"
                  r"wire\b[^=]*;|reg\b|integer\b|genvar\b|\)|\(|$)")
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready")
HEADER = ("# Deliberate test bugs. dv/mutants/run.sh applies each row to a copy of the tree\n"
          "# under build/mutants/<id>/ and runs its test there. Never apply them to the product.\n"
          "id\tfile\tline\told\tnew\tunit\ttest\n")


def unit_files():
    for listing in sorted(glob.glob("rtl/*/files.f")):
        unit = os.path.basename(os.path.dirname(listing))
        for name in open(listing).read().split():
            if name.startswith("rtl/%s/" % unit):
                yield unit, name


def one_bit_names(lines):
    names = set()
    for text in lines:
        m = re.match(r"\s*(?:output\s+)?(?:wire|reg)\s+(\w+)\s*;", text)
        if m:
            names.add(m.group(1))
    return names


def applicable(text):
    code = text.split("//")[0]
    return [op for op in OPERATORS if re.search(op[0], code)]


def existing_rows(table):
    rows = []
    if os.path.exists(table):
        for text in open(table):
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            rows.append(text.rstrip("\n").split("\t"))
    return rows


def changed_lines(since):
    """Lines of each unit file added or changed since the commit, from git diff."""
    changed = {}
    for unit, name in unit_files():
        diff = subprocess.run(["git", "diff", "-U0", since, "--", name], capture_output=True,
                              text=True, check=True).stdout
        for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            first, count = int(m.group(1)), int(m.group(2) or 1)
            changed.setdefault(name, set()).update(range(first, first + count))
    return changed


def candidates(table, since=None):
    taken = {(r[1], r[2]) for r in existing_rows(table)}
    changed = changed_lines(since) if since else None
    for unit, name in unit_files():
        lines = open(name).read().split("\n")
        singles = one_bit_names(lines)
        for number, text in enumerate(lines, 1):
            # Reset lines are left out because every test dies on them
            if SKIP.match(text) or "rst_n" in text or not applicable(text) or (name, str(number)) in taken:
                continue
            if changed is not None and number not in changed.get(name, ()):
                continue
            m = re.match(r"\s*assign\s+(\w+)\s*=", text)
            control = CONTROL.search(text) or (m and m.group(1) in singles)
            print("%s:%d %s" % (name, number, "control" if control else "data"))


# Units without a testbench of their own, and the test that reaches them best
SHARED_TESTS = {"cps": "unit/rcm", "ivl": "top/sig_chk", "cmp": "top/cmp_ar"}
CMP_GROUPS = [("ack", "top/cmp_ack"), ("inv", "top/cmp_inv"), ("resp", "top/cmp_resp"),
              ("ret", "top/cmp_ret"), ("_aw", "top/cmp_aw"), ("_ar", "top/cmp_ar"),
              ("_w", "top/cmp_w")]


def test_for(unit, text):
    if os.path.exists("dv/unit/%s/test.f" % unit):
        return "unit/" + unit
    if unit == "cmp":
        for key, test in CMP_GROUPS:
            if key in text.lower():
                return test
    return SHARED_TESTS.get(unit, "top/program_copysum")


def table(table_path):
    rows = existing_rows(table_path)
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    units = {name: unit for unit, name in unit_files()}
    out = []
    for pick in sys.stdin.read().split():
        name, number = pick.rsplit(":", 1)
        text = open(name).read().split("\n")[int(number) - 1]
        ops = applicable(text)
        pattern, replacement, _ = ops[next_id % len(ops)]
        code, _, comment = text.partition("//")
        mutated = re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
        unit = units[name]
        out.append("m%02d\t%s\t%s\t%s\t%s\t%s\t%s\n" % (next_id, name, number, text.strip(),
                                                        mutated.strip(), unit, test_for(unit, text)))
        next_id += 1
    fresh = not os.path.exists(table_path) or os.path.getsize(table_path) == 0
    with open(table_path, "a") as handle:
        if fresh:
            handle.write(HEADER)
        handle.writelines(out)


def mutate(name, number, old, new):
    lines = open(name).read().split("\n")
    current = lines[number - 1]
    if current.strip() != old:
        return False
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + new
    open(name, "w").write("\n".join(lines))
    return True


def check(table_path):
    stale = 0
    for row in existing_rows(table_path):
        lines = open(row[1]).read().split("\n")
        number = int(row[2])
        if number > len(lines) or lines[number - 1].strip() != row[3]:
            print("%s: %s:%s no longer holds its old text" % (row[0], row[1], row[2]))
            stale += 1
    return stale == 0


def nearest(name, number, old):
    """The line of name whose text is old, nearest to number, or None."""
    lines = open(name).read().split("\n")
    hits = [i + 1 for i, text in enumerate(lines) if text.strip() == old.strip()]
    return min(hits, key=lambda n: abs(n - number)) if hits else None


def follow(table_path, exclusions_path):
    """Moves each stale row of the mutant table and of the coverage exclusions to the
    nearest line that still holds its text. Rows whose text is gone are printed and kept."""
    lost = 0
    out = []
    for text in open(table_path).read().split("\n"):
        row = text.split("\t")
        if len(row) == 7 and not text.startswith("#") and row[0] != "id":
            found = nearest(row[1], int(row[2]), row[3])
            if found is None:
                print("%s: %s has no line '%s'" % (row[0], row[1], row[3]))
                lost += 1
            else:
                row[2] = str(found)
            text = "\t".join(row)
        out.append(text)
    open(table_path, "w").write("\n".join(out))
    head = re.compile(r"^(line|branch|expr) (\S+):(\d+)( .*?)? \| (.*) \| ([^|]*)$")
    out = []
    for text in open(exclusions_path).read().split("\n"):
        match = head.match(text)
        if match:
            kind, path, number, point, quoted, reason = match.groups()
            found = nearest(path, int(number), quoted)
            if found is None:
                print("%s: %s has no line '%s'" % (exclusions_path, path, quoted))
                lost += 1
            else:
                text = "%s %s:%d%s | %s | %s" % (kind, path, found, point or "", quoted, reason)
        out.append(text)
    open(exclusions_path, "w").write("\n".join(out))
    return lost == 0


if __name__ == "__main__":
    if sys.argv[1] == "candidates":
        candidates(sys.argv[2], sys.argv[3] if len(sys.argv) > 3 else None)
    elif sys.argv[1] == "table":
        table(sys.argv[2])
    elif sys.argv[1] == "follow":
        sys.exit(0 if follow(sys.argv[2], sys.argv[3]) else 1)
    elif sys.argv[1] == "check":
        sys.exit(0 if check(sys.argv[2]) else 1)
    elif sys.argv[1] == "apply":
        sys.exit(0 if mutate(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]) else 3)
