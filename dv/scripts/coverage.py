#!/usr/bin/env python3
"""Merges Verilator coverage data of the RTL and checks it against the targets.

Usage: coverage.py DATA_DIR OUT_DIR
"""
import glob
import os
import re
import sys

TARGET_LINES = 90.0
TARGET_BRANCHES = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
KNOWN = "dv/tests/known_issues.txt"
COVER_SOURCES = ["dv/cover/*.sv", "rtl/*_chk.sv"]
EXCLUSION_KINDS = ("unreachable", "defensive", "parameter")

# Units by file name, first match wins
UNITS = [
    ("fast_path", r"otoe_(fast_path|fp_\w+|tpl_store|tx_out)\.v$"),
    ("tx_sched", r"otoe_tx_\w+\.v$"),
    ("host_dma", r"otoe_(host_dma|dma_\w+)\.v$"),
    ("rtx_buf", r"otoe_rtx_\w+\.v$"),
    ("rx", r"otoe_rx_\w+\.v$"),
    ("sess_exec", r"otoe_(sess_exec|exec_\w+)\.v$"),
    ("sess_table", r"otoe_(sess_table|timer_wheel)\.v$"),
    ("regs", r"otoe_regs(_\w+)?\.v$"),
    ("top", r"otoe_(top|ram_\w+)\.v$"),
]

# Line points that stand for one arm of a decision
BRANCH_ARMS = ("if", "else", "elsif", "case")


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return "other"


def rtl_path(path):
    """rtl/<file>.v for a design source, None for anything else."""
    match = re.search(r"(?:^|/)(rtl/[^/]+\.v)$", path)
    return match.group(1) if match else None


def expand(ranges):
    lines = set()
    for part in ranges.split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def read_data(files):
    """Sums the counts of every point over the data files."""
    points = {}
    for name in files:
        with open(name, encoding="utf-8", errors="replace") as handle:
            first = handle.readline()
            if not first.startswith("# SystemC::Coverage"):
                raise ValueError(f"{name}: not a coverage data file")
            for number, line in enumerate(handle, 2):
                line = line.rstrip("\n")
                if not line:
                    continue
                match = re.match(r"^C '(.*)' (\d+)$", line)
                if not match:
                    raise ValueError(f"{name}:{number}: line does not parse")
                fields = {}
                for item in match.group(1).split("\x01"):
                    if "\x02" in item:
                        key, value = item.split("\x02", 1)
                        fields[key] = value
                kind = fields.get("t", "")
                if kind == "user" or kind == "covergroup":
                    if kind == "user":
                        label = fields.get("o", "")
                    else:
                        label = fields.get("h", "")
                    key = ("user", label)
                else:
                    path = rtl_path(fields.get("f", ""))
                    if path is None:
                        continue
                    key = (kind, path, int(fields.get("l", 0)), fields.get("n", ""),
                           fields.get("o", ""), fields.get("S", ""))
                points[key] = points.get(key, 0) + int(match.group(2))
    return points


def read_exclusions(problems):
    rules = []
    if not os.path.exists(EXCLUSIONS):
        problems.append(f"FAIL coverage_exclusions: {EXCLUSIONS} is missing")
        return rules
    with open(EXCLUSIONS, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+\.v):(\d+)(?:-(\d+))?: (\w+): (.+)$", line)
            if not match or match.group(4) not in EXCLUSION_KINDS:
                problems.append(f"FAIL coverage_exclusions: line {number} does not parse")
                continue
            if match.group(4) == "defensive" and not re.search(r"\ba_\w+", match.group(5)):
                problems.append(
                    f"FAIL coverage_exclusions: line {number} names no assertion")
            low = int(match.group(2))
            high = int(match.group(3) or low)
            rules.append({"file": match.group(1), "low": low, "high": high,
                          "line": number, "used": 0})
    return rules


def excluded(rules, path, lines):
    for rule in rules:
        if rule["file"] == path and any(rule["low"] <= l <= rule["high"] for l in lines):
            rule["used"] += 1
            return True
    return False


def known_line(name, message):
    """The known-issue line of the result whose pattern matches the message."""
    if not os.path.exists(KNOWN):
        return None
    base = re.sub(r"_seed\d+$", "", name)
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            # Cover bin names carry dots and brackets
            match = re.match(r"^([\w.\[\]]+): /(.*?)/ ", line)
            if match and match.group(1) in (name, base) and re.search(match.group(2), message):
                return line.strip()
    return None


def cover_names():
    """Names of the cover properties written in the cover modules and checkers."""
    names = []
    for pattern in COVER_SOURCES:
        for path in sorted(glob.glob(pattern)):
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
            for match in re.finditer(r"\b(\w+)\s*:\s*cover\s+property\b", text):
                names.append((match.group(1), path))
    return names


def main():
    data_dir, out_dir = sys.argv[1], sys.argv[2]
    os.makedirs(out_dir, exist_ok=True)
    lines_out = []
    problems = []
    files = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not files:
        print(f"FAIL coverage: no coverage data in {data_dir}")
        print("coverage: no data")
        return 1
    points = read_data(files)
    rules = read_exclusions(problems)

    # Lines and branches of every RTL file
    line_hits = {}
    branches = {}
    for key, count in points.items():
        if key[0] == "user":
            continue
        kind, path, line, column, comment, ranges = key
        span = expand(ranges) or {line}
        # A line counts as run when any block or branch arm that holds it ran
        if ranges and (kind == "line" or (kind == "branch" and not comment.startswith("cond"))):
            for number in span:
                line_hits[(path, number)] = max(line_hits.get((path, number), 0), count)
        if kind == "branch" or (kind == "line" and comment in BRANCH_ARMS):
            arm = (path, line, column, comment)
            branches[arm] = (max(branches.get(arm, (0, span))[0], count), span)

    excluded_lines = {k for k in line_hits if excluded(rules, k[0], {k[1]})}
    excluded_arms = {k for k, v in branches.items() if excluded(rules, k[0], {k[1]} | v[1])}
    for rule in rules:
        if rule["used"] == 0:
            problems.append(f"FAIL coverage_exclusions: line {rule['line']} matches "
                            "no line or branch in the data")

    # Figures per unit
    units = {}
    for (path, number), count in line_hits.items():
        if (path, number) in excluded_lines:
            continue
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[0] += 1
        entry[1] += count > 0
    for arm, (count, _) in branches.items():
        if arm in excluded_arms:
            continue
        entry = units.setdefault(unit_of(arm[0]), [0, 0, 0, 0])
        entry[2] += 1
        entry[3] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    report = ["unit          lines         %    branches      %"]
    totals = [0, 0, 0, 0]
    for name in sorted(units):
        lines_all, lines_hit, arms_all, arms_hit = units[name]
        totals = [a + b for a, b in zip(totals, units[name])]
        report.append(f"{name:<12} {lines_hit:>5}/{lines_all:<5} {percent(lines_hit, lines_all):5.1f}"
                      f"  {arms_hit:>5}/{arms_all:<5} {percent(arms_hit, arms_all):5.1f}")
    report.append(f"{'total':<12} {totals[1]:>5}/{totals[0]:<5} {percent(totals[1], totals[0]):5.1f}"
                  f"  {totals[3]:>5}/{totals[2]:<5} {percent(totals[3], totals[2]):5.1f}")
    report.append(f"excluded: {len(excluded_lines)} lines and {len(excluded_arms)} branches "
                  f"by {len(rules)} entries of {EXCLUSIONS}")
    line_figure = percent(totals[1], totals[0])
    branch_figure = percent(totals[3], totals[2])
    if totals[0] == 0 or totals[2] == 0:
        problems.append("FAIL coverage: the data holds no RTL line or branch")
    lines_out.append(("coverage_lines", line_figure >= TARGET_LINES,
                      f"{line_figure:.1f}% of {totals[0]} lines (target {TARGET_LINES:.0f}%)"))
    lines_out.append(("coverage_branches", branch_figure >= TARGET_BRANCHES,
                      f"{branch_figure:.1f}% of {totals[2]} branches "
                      f"(target {TARGET_BRANCHES:.0f}%)"))

    # Cover points by name
    hits = {}
    for key, count in points.items():
        if key[0] == "user":
            hits[key[1]] = hits.get(key[1], 0) + count
    names = cover_names()
    seen = set()
    for name, source in names:
        if name in seen:
            problems.append(f"FAIL cover_{name}: the name is used twice")
            continue
        seen.add(name)
        if name not in hits:
            lines_out.append((f"cover_{name}", False, f"no coverage point in the data ({source})"))
        else:
            lines_out.append((f"cover_{name}", hits[name] > 0, f"{hits[name]} hits"))
    for name, count in sorted(hits.items()):
        if "." in name:
            lines_out.append((f"cover_{name}", count > 0, f"{count} hits"))

    # Missed lines and branches, for finding the gaps
    with open(os.path.join(out_dir, "missed.txt"), "w", encoding="utf-8") as handle:
        for (path, number), count in sorted(line_hits.items()):
            if count == 0 and (path, number) not in excluded_lines:
                handle.write(f"{path}:{number}: line\n")
        for arm, (count, _) in sorted(branches.items()):
            if count == 0 and arm not in excluded_arms:
                handle.write(f"{arm[0]}:{arm[1]}: branch {arm[3]} at column {arm[2]}\n")

    status = 0
    results = []
    for name, ok, text in lines_out:
        if ok:
            results.append(f"PASS {name}: {text}")
            continue
        entry = known_line(name, text)
        if entry:
            results.append(f"KNOWN {name}: {text} (known issue)")
        else:
            results.append(f"FAIL {name}: {text}")
            status = 1
    for problem in problems:
        results.append(problem)
        status = 1
    passed = sum(r.startswith("PASS") for r in results)
    failed = sum(r.startswith("FAIL") for r in results)
    known = sum(r.startswith("KNOWN") for r in results)
    summary = (f"coverage: lines {line_figure:.1f}%, branches {branch_figure:.1f}% "
               f"from {len(files)} runs; {passed} passed, {failed} failed, {known} known")
    text = "\n".join(report + results + [summary]) + "\n"
    with open(os.path.join(out_dir, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
