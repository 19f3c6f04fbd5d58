#!/usr/bin/env python3
"""Line, branch, expression and cover-point figures of the coverage data that dv/run_tests.sh DIR left."""

import collections
import os
import re
import subprocess
import sys

LIMIT = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_FILE = "dv/checkers/rdd_cover.sv"
RECORD = re.compile(r"^C '(.*)' (\d+)$")

errors = []


def fail(message):
    errors.append(message)
    print("ERROR " + message)


def test_names(path):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                names.append(words[0])
    return names


# Every run that dv/run_tests.sh would start, whatever its suite, with its coverage file
def expected_runs(out):
    result = subprocess.run(["dv/run_tests.sh", "--list", out], capture_output=True, text=True)
    if result.returncode != 0:
        fail("dv/run_tests.sh --list failed: " + result.stderr.strip())
        return {}
    runs = {}
    for line in result.stdout.splitlines():
        name, path = line.split()
        runs[name] = path
    return runs


# Files that a build or a run reads. Coverage data older than any of them is stale.
NOT_SOURCES = ("dv/coverage/report.py", "dv/coverage/exclusions.txt", "dv/known_failures.txt",
               "dv/mutants/")


def newest_source():
    newest = (0.0, "")
    for root in ("rtl", "dv"):
        for folder, _, files in os.walk(root):
            for name in files:
                path = os.path.join(folder, name)
                if path.startswith(NOT_SOURCES) or "__pycache__" in path:
                    continue
                newest = max(newest, (os.path.getmtime(path), path))
    return newest


# Coverage file records: C '<key>' count, key fields separated by \x01, name and value by \x02
def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                fail(f"{path}:{number}: unparsable record")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            if not {"f", "l", "page"} <= fields.keys():
                fail(f"{path}:{number}: record without file, line or page")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# Exclusion lines: "line FILE:LINE | TEXT | REASON" drops every point of that source line,
# "branch FILE:LINE ARM | TEXT | REASON" drops one arm (if, else, elsif, case, cond_then,
# cond_else), "expr FILE:LINE TERM | TEXT | REASON" drops one expression term as verilator_coverage
# prints it (for example "(a==1 && b==0) => 1"), and "cover NAME | REASON" waives a cover point.
# TEXT must still be the source line. Source lines and terms may hold " | ", so the head is
# matched by pattern and the reason is what follows the last " | ".
HEADS = (
    ("line", re.compile(r"^line (\S+):(\d+)() \| (.*)$")),
    ("branch", re.compile(r"^branch (\S+):(\d+) (if|else|elsif|case|cond_then|cond_else) \| (.*)$")),
    ("expr", re.compile(r"^expr (\S+):(\d+) (\(.*?\) => [01]) \| (.*)$")),
)


def read_exclusions():
    excluded = {"line": {}, "branch": {}, "expr": {}}
    covers = {}
    if not os.path.isfile(EXCLUSIONS):
        fail(f"{EXCLUSIONS} is missing")
        return excluded, covers
    with open(EXCLUSIONS) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{EXCLUSIONS}:{number}"
            cover = re.match(r"^cover (c_\w+) \| (.+)$", text)
            if cover:
                covers[cover.group(1)] = cover.group(2)
                continue
            for kind, pattern in HEADS:
                match = pattern.match(text)
                if match:
                    break
            else:
                fail(f"{where}: expected 'line FILE:LINE | TEXT | REASON', "
                     "'branch FILE:LINE ARM | TEXT | REASON', 'expr FILE:LINE TERM | TEXT | REASON' "
                     "or 'cover NAME | REASON'")
                continue
            path, lineno, point, rest = match.groups()
            quoted, _, reason = rest.rpartition(" | ")
            if not quoted or not reason.strip():
                fail(f"{where}: no source text or no reason")
                continue
            try:
                source = open(path).read().split("\n")[int(lineno) - 1]
            except (OSError, ValueError, IndexError):
                fail(f"{where}: {path}:{lineno} does not exist")
                continue
            if source.strip() == rest.strip():
                fail(f"{where}: no reason")
                continue
            if source.strip() != quoted.strip():
                fail(f"{where}: {path}:{lineno} no longer reads '{quoted.strip()}'")
                continue
            excluded[kind][(path, int(lineno), point)] = reason.strip()
    return excluded, covers


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/sim/")


# Verilator writes one point per decision arm, either on the v_branch page (the if and else arms
# of an if, with an empty else for an if that has none, and the cond_then and cond_else arms of
# ?:) or on the v_line page (the arms of an if-else-if chain as elsif, if and else, and one case
# point per item including default). Each of these is one branch. Only the v_line "block"
# points, the straight-line code of a process, are not branches.
def is_branch(point):
    kind = point["page"].split("/")[0]
    return kind == "v_branch" or (kind == "v_line" and point.get("o") != "block")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


KINDS = ("line", "branch", "expr")
UNIT_KINDS = ("line", "branch")
KIND_NAMES = {"line": "line", "branch": "branch", "expr": "expression"}
PLURALS = {"line": "lines", "branch": "branches", "expr": "expression terms"}


def figure(pair):
    return f"{pair[0]:>6}/{pair[1]:<6} {percent(*pair):5.1f}%"


def place_order(text):
    path, _, rest = text.partition(":")
    return path, int(rest.split()[0]), rest


# Hit and total points per unit and kind after the given exclusions. A source line counts once
# and is covered when every point that lists it in its S range was hit, as verilator_coverage
# --annotate marks it. Every branch arm and every expression term is one point. A line exclusion
# drops every point on that line, including its expression terms.
def tally(rtl, excluded):
    result = {kind: collections.defaultdict(lambda: [0, 0]) for kind in KINDS}
    result["used"] = set()
    result["uncovered"] = []
    line_state = {}
    for (path, lineno, _, page, comment), entry in rtl.items():
        unit = unit_of(path)
        hit = entry["count"] > 0
        if (path, lineno, "") in excluded["line"]:
            result["used"].add((path, lineno, ""))
            continue
        if page == "v_expr":
            if (path, lineno, comment) in excluded["expr"]:
                result["used"].add((path, lineno, comment))
                continue
            result["expr"][unit][1] += 1
            result["expr"][unit][0] += hit
            if not hit:
                result["uncovered"].append(f"{path}:{lineno} expr {comment}")
            continue
        if (path, lineno, comment) in excluded["branch"]:
            result["used"].add((path, lineno, comment))
            continue
        for line in entry["lines"]:
            if (path, line, "") in excluded["line"]:
                result["used"].add((path, line, ""))
                continue
            line_state[(path, line)] = line_state.get((path, line), True) and hit
        if entry["branch"]:
            result["branch"][unit][1] += 1
            result["branch"][unit][0] += hit
            if not hit:
                result["uncovered"].append(f"{path}:{lineno} branch {comment}")
    for (path, line), hit in sorted(line_state.items()):
        result["line"][unit_of(path)][1] += 1
        result["line"][unit_of(path)][0] += hit
        if not hit:
            result["uncovered"].append(f"{path}:{line} line")
    return result


def main():
    if len(sys.argv) != 2:
        print("usage: dv/coverage/report.py BUILD_DIR")
        return 2
    out = sys.argv[1]
    report_dir = os.path.join(out, "coverage")
    os.makedirs(report_dir, exist_ok=True)

    # A failing run stops in $fatal and writes no data, which is expected only of a listed failure
    runs = expected_runs(out)
    known = set(test_names("dv/known_failures.txt")) if os.path.isfile("dv/known_failures.txt") else set()
    present = {name: path for name, path in runs.items() if os.path.isfile(path)}
    for name in sorted(runs.keys() - present.keys()):
        if name in known:
            print(f"note: no coverage data from {name}, listed in dv/known_failures.txt")
        else:
            fail(f"no coverage data from {name} ({runs[name]}), run make test first")
    if not present:
        fail("no coverage data at all")
        return 1
    source_time, source = newest_source()
    stale = sorted(name for name, path in present.items() if os.path.getmtime(path) < source_time)
    for name in stale:
        fail(f"coverage data of {name} ({present[name]}) is older than {source}, run make test again")
    if stale:
        return 1
    print(f"coverage data of {len(present)} runs: " + ", ".join(
        f"{count} {suite}" for suite, count in sorted(collections.Counter(
            name.split("/")[0] for name in present).items())))

    # Merge with the standard tool, then read the merged database
    merged = os.path.join(report_dir, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(present.values()),
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        fail("verilator_coverage --write failed: " + result.stderr.strip())
        return 1
    result = subprocess.run(["verilator_coverage", "--annotate", os.path.join(report_dir, "annotated"),
                             "--annotate-points", merged], capture_output=True, text=True)
    if result.returncode != 0:
        fail("verilator_coverage --annotate failed: " + result.stderr.strip())
    points = read_points(merged)
    excluded, excluded_covers = read_exclusions()

    # RTL points summed over instances and runs, keyed by file, line, column, page and comment
    rtl = collections.OrderedDict()
    for point in points:
        page = point["page"].split("/")[0]
        if not is_rtl(point["f"]) or page not in ("v_line", "v_branch", "v_expr"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), page, point.get("o", ""))
        entry = rtl.setdefault(key, {"count": 0, "lines": set(), "branch": is_branch(point)})
        entry["count"] += point["count"]
        entry["lines"] |= line_set(point.get("S", ""))
    for page, name in (("v_line", "line"), ("v_branch", "branch"), ("v_expr", "expression")):
        if not any(key[3] == page for key in rtl):
            fail(f"no RTL {name} points in the merged data")

    raw = tally(rtl, {"line": {}, "branch": {}, "expr": {}})
    final = tally(rtl, excluded)
    for kind, places in excluded.items():
        for place in sorted(places.keys() - final["used"]):
            fail(f"{kind} exclusion {place[0]}:{place[1]} {place[2]} matches no coverage point")
    with open(os.path.join(report_dir, "uncovered.txt"), "w") as handle:
        handle.write("".join(text + "\n" for text in sorted(final["uncovered"], key=place_order)))

    # Figures per unit, before and after the exclusions
    print(f"{'unit':8} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'expr terms':>13} {'%':>6}"
          f"   {'before exclusions':>23}")
    totals = {}
    for unit in sorted(set().union(*(raw[kind].keys() for kind in KINDS))):
        print(f"{unit:8} " + " ".join(figure(final[kind][unit]) for kind in KINDS) + "   "
              + " ".join(f"{percent(*raw[kind][unit]):6.1f}%" for kind in KINDS))
        for kind in KINDS:
            totals.setdefault(kind, [[0, 0], [0, 0]])
            for index, source in enumerate((final, raw)):
                totals[kind][index][0] += source[kind][unit][0]
                totals[kind][index][1] += source[kind][unit][1]
    print(f"{'rtl':8} " + " ".join(figure(totals[kind][0]) for kind in KINDS) + "   "
          + " ".join(f"{percent(*totals[kind][1]):6.1f}%" for kind in KINDS))
    print(f"excluded: {len(excluded['line'])} lines, {len(excluded['branch'])} branch arms, "
          f"{len(excluded['expr'])} expression terms; uncovered list: "
          f"{os.path.join(report_dir, 'uncovered.txt')}")
    print(f"limit: {LIMIT:.0f}% of the rtl row for each kind, and of each unit's lines and branches")
    for kind in KINDS:
        value = percent(*totals[kind][0])
        if value < LIMIT:
            fail(f"{KIND_NAMES[kind]} coverage {value:.1f}% is below {LIMIT:.0f}%")
    for unit in sorted(set().union(*(final[kind].keys() for kind in UNIT_KINDS))):
        low = [kind for kind in UNIT_KINDS if percent(*final[kind][unit]) < LIMIT]
        if low:
            fail(f"rtl/{unit}/ is below {LIMIT:.0f}%: " + ", ".join(
                f"{PLURALS[kind]} {final[kind][unit][0]} of {final[kind][unit][1]} "
                f"({percent(*final[kind][unit]):.1f}%)" for kind in UNIT_KINDS))

    # Cover points, with the runs that hit each. Every run must also carry expression points,
    # to catch a build that lost --coverage-expr.
    declared = re.findall(r"^\s*(c_\w+)\s*:\s*$", open(COVER_FILE).read(), re.M)
    counts = collections.Counter()
    tests = collections.defaultdict(list)
    for name, path in sorted(present.items()):
        seen = collections.Counter()
        has_expr = False
        for point in read_points(path):
            if point["f"] == COVER_FILE and point["page"].startswith("v_user"):
                seen[point.get("o", "").split(".")[-1]] += point["count"]
            has_expr = has_expr or (point["page"].startswith("v_expr") and is_rtl(point["f"]))
        if not has_expr:
            fail(f"{path} holds no RTL expression points")
        for cover, count in seen.items():
            counts[cover] += count
            if count:
                tests[cover].append(name)
    if not declared:
        fail(f"no cover points declared in {COVER_FILE}")
    print(f"\n{'cover point':30} {'hits':>9}  runs that hit it")
    for cover in declared:
        if cover not in counts:
            fail(f"cover point {cover} is not in the coverage data")
            continue
        runs_hit = tests[cover]
        shown = ", ".join(runs_hit[:4]) + (f" and {len(runs_hit) - 4} more" if len(runs_hit) > 4 else "")
        note = f"  (waived: {excluded_covers[cover]})" if not counts[cover] and cover in excluded_covers else ""
        print(f"{cover:30} {counts[cover]:>9}  {shown}{note}")
        if not counts[cover] and cover not in excluded_covers:
            fail(f"cover point {cover} was never hit")
    for cover in sorted(excluded_covers.keys() - set(declared)):
        fail(f"waived cover point {cover} is not declared in {COVER_FILE}")

    return 1 if errors else 0


if __name__ == "__main__":
    status = main()
    if status == 0:
        print("\ncoverage check passed")
    elif errors:
        print(f"\ncoverage check FAILED ({len(errors)} errors)")
    sys.exit(status)
