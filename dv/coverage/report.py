#!/usr/bin/env python3
"""Line, branch and cover-point figures of a coverage run (RDD_COVERAGE=1 dv/run_tests.sh DIR)."""

import collections
import glob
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


def expected_runs(out):
    runs = {}
    for flist in sorted(glob.glob("dv/unit/*/test.f")):
        name = os.path.basename(os.path.dirname(flist))
        runs["unit/" + name] = os.path.join(out, "unit", name, "run.dat")
    for prefix, tlist in (("top", "dv/top/tests.txt"), ("reduced", "dv/top/tests_reduced.txt")):
        for name in test_names(tlist):
            runs[prefix + "/" + name] = os.path.join(out, prefix, name + ".dat")
    return runs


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
# cond_else), "cover NAME | REASON" waives a cover point. TEXT must still be the source line.
def read_exclusions():
    lines, arms, covers = {}, {}, {}
    if not os.path.isfile(EXCLUSIONS):
        fail(f"{EXCLUSIONS} is missing")
        return lines, arms, covers
    with open(EXCLUSIONS) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            where = f"{EXCLUSIONS}:{number}"
            words = parts[0].split()
            if words[0] in ("line", "branch") and len(parts) == 3 and parts[2] and \
                    len(words) == (2 if words[0] == "line" else 3):
                path, _, lineno = words[1].rpartition(":")
                try:
                    source = open(path).read().split("\n")[int(lineno) - 1]
                except (OSError, ValueError, IndexError):
                    fail(f"{where}: {words[1]} does not exist")
                    continue
                if source.strip() != parts[1]:
                    fail(f"{where}: {words[1]} no longer reads '{parts[1]}'")
                    continue
                if words[0] == "line":
                    lines[(path, int(lineno))] = parts[2]
                else:
                    arms[(path, int(lineno), words[2])] = parts[2]
            elif words[0] == "cover" and len(words) == 2 and len(parts) == 2 and parts[1]:
                covers[words[1]] = parts[1]
            else:
                fail(f"{where}: expected 'line FILE:LINE | TEXT | REASON', "
                     "'branch FILE:LINE ARM | TEXT | REASON' or 'cover NAME | REASON'")
    return lines, arms, covers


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
            fail(f"no coverage data from {name} ({runs[name]})")
    if not present:
        fail("no coverage data at all")
        return 1

    # Merge with the standard tool, then read the merged database
    merged = os.path.join(report_dir, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(present.values()),
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        fail("verilator_coverage --write failed: " + result.stderr.strip())
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(report_dir, "annotated"),
                    "--annotate-points", merged], capture_output=True, text=True)
    points = read_points(merged)
    excluded_lines, excluded_arms, excluded_covers = read_exclusions()

    # RTL points summed over instances and runs. A source line counts once and is covered when
    # every point that lists it in its S range was hit, as verilator_coverage --annotate marks it.
    rtl = collections.OrderedDict()
    for point in points:
        if not is_rtl(point["f"]) or point["page"].split("/")[0] not in ("v_line", "v_branch"):
            continue
        key = (point["f"], int(point["l"]), point.get("n", ""), point["page"].split("/")[0],
               point.get("o", ""))
        entry = rtl.setdefault(key, {"count": 0, "lines": set(), "branch": is_branch(point)})
        entry["count"] += point["count"]
        entry["lines"] |= line_set(point.get("S", ""))
    if not rtl:
        fail("no RTL line or branch points in the merged data")

    used_exclusions = set()
    line_state = {}
    branches = collections.defaultdict(lambda: [0, 0])
    uncovered = []
    for (path, lineno, _, kind, comment), entry in rtl.items():
        if (path, lineno) in excluded_lines:
            used_exclusions.add((path, lineno))
            continue
        if (path, lineno, comment) in excluded_arms:
            used_exclusions.add((path, lineno, comment))
            continue
        hit = entry["count"] > 0
        for line in entry["lines"]:
            if (path, line) in excluded_lines:
                used_exclusions.add((path, line))
                continue
            line_state[(path, line)] = line_state.get((path, line), True) and hit
        if entry["branch"]:
            branches[unit_of(path)][1] += 1
            branches[unit_of(path)][0] += hit
            if not hit:
                uncovered.append(f"{path}:{lineno} branch {comment}")
    for place in sorted((excluded_lines.keys() | excluded_arms.keys()) - used_exclusions):
        fail(f"exclusion {place[0]}:{place[1]} {' '.join(place[2:])} matches no coverage point")

    lines = collections.defaultdict(lambda: [0, 0])
    for (path, line), hit in sorted(line_state.items()):
        lines[unit_of(path)][1] += 1
        lines[unit_of(path)][0] += hit
        if not hit:
            uncovered.append(f"{path}:{line} line")
    with open(os.path.join(report_dir, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(sorted(uncovered, key=lambda text: (text.split(":")[0],
                                                                     int(text.split(":")[1].split()[0]))))
                     + "\n")

    # Figures per unit
    print(f"{'unit':8} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    total_lines, total_branches = [0, 0], [0, 0]
    for unit in sorted(lines.keys() | branches.keys()):
        hit_l, all_l = lines[unit]
        hit_b, all_b = branches[unit]
        total_lines = [total_lines[0] + hit_l, total_lines[1] + all_l]
        total_branches = [total_branches[0] + hit_b, total_branches[1] + all_b]
        print(f"{unit:8} {hit_l:>7}/{all_l:<7} {percent(hit_l, all_l):6.1f}% "
              f"{hit_b:>7}/{all_b:<7} {percent(hit_b, all_b):6.1f}%")
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    print(f"{'rtl':8} {total_lines[0]:>7}/{total_lines[1]:<7} {line_pct:6.1f}% "
          f"{total_branches[0]:>7}/{total_branches[1]:<7} {branch_pct:6.1f}%")
    print(f"excluded: {len(excluded_lines)} lines, {len(excluded_arms)} branch arms; uncovered list: "
          f"{os.path.join(report_dir, 'uncovered.txt')}")
    if line_pct < LIMIT:
        fail(f"line coverage {line_pct:.1f}% is below {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        fail(f"branch coverage {branch_pct:.1f}% is below {LIMIT:.0f}%")

    # Cover points, with the runs that hit each
    declared = re.findall(r"^\s*(c_\w+)\s*:\s*$", open(COVER_FILE).read(), re.M)
    counts = collections.Counter()
    tests = collections.defaultdict(list)
    for name, path in sorted(present.items()):
        seen = collections.Counter()
        for point in read_points(path):
            if point["f"] == COVER_FILE and point["page"].startswith("v_user"):
                seen[point.get("o", "").split(".")[-1]] += point["count"]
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

    if errors:
        print(f"\ncoverage check FAILED ({len(errors)} errors)")
        return 1
    print("\ncoverage check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
