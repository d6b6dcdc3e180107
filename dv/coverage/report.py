#!/usr/bin/env python3
"""Coverage summary from a merged Verilator coverage data file."""

import collections
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_ARMS = {"if", "else", "elsif", "case", "default", "cond_then", "cond_else", "then"}


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def parse(path):
    """Yield the fields and count of every point, failing on any line it cannot read."""
    point = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = point.match(line)
            if not match:
                fail(f"{path}:{number}: unparsed line: {line[:120]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    fail(f"{path}:{number}: unparsed field: {item[:60]}")
                key, value = item.split("\x02", 1)
                fields[key] = value
            yield fields, int(match.group(2))


def read_reasons(path):
    """Toggle exclusions: one pattern ('signal[bit]:edge') and its reason per line."""
    reasons = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                fail(f"{path}:{number}: exclusion without a reason")
            reasons.append((re.compile(pattern), reason.strip(), [0]))
    return reasons


def read_line_exclusions(path):
    """Line exclusions: 'unit:line:kind', the source text of that line in backquotes, and a reason."""
    entry = re.compile(r"^(\w+):(\d+):(\S+)\s+`([^`]*)`\s*(.*)$")
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = entry.match(line)
            if not match:
                fail(f"{path}:{number}: not 'unit:line:kind `source text` reason': {line[:80]}")
            unit, line_number, kind, text, reason = match.groups()
            if not reason.strip():
                fail(f"{path}:{number}: exclusion without a reason")
            exclusions.append({"unit": unit, "line": int(line_number), "kind": re.compile(kind), "text": text.strip(),
                               "reason": reason.strip(), "where": f"{path}:{number}", "used": [0]})
    return exclusions


def check_line_texts(exclusions, sources):
    """Fail when an exclusion's line no longer holds the source text it names."""
    for exclusion in exclusions:
        path = sources.get(exclusion["unit"])
        if path is None:
            fail(f"{exclusion['where']}: no point of unit {exclusion['unit']} in the data")
        with open(path, encoding="utf-8", errors="replace") as source:
            lines = source.read().splitlines()
        number = exclusion["line"]
        found = lines[number - 1].strip() if 0 < number <= len(lines) else "(past the end of the file)"
        if found != exclusion["text"]:
            fail(f"{exclusion['where']}: {exclusion['unit']} line {number} reads `{found}`, "
                 f"not `{exclusion['text']}`; move or remove the exclusion")


def source_path(name):
    """A source named in the data, relative to the working folder or to the repository."""
    root = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    for candidate in (name, os.path.join(root, name)):
        if os.path.isfile(candidate):
            return candidate
    return None


def main():
    if len(sys.argv) != 5:
        fail("usage: report.py MERGED_DAT LINE_EXCLUSIONS TOGGLE_EXCLUSIONS OUTPUT")
    data_path, line_exclusion_path, exclusion_path, output_path = sys.argv[1:]
    exclusions = read_reasons(exclusion_path)
    line_exclusions = read_line_exclusions(line_exclusion_path)
    sources = {}

    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    unhit = collections.defaultdict(list)
    toggles = collections.defaultdict(lambda: [0, 0, 0])  # points, hit, excluded
    toggle_missing = []
    groups = collections.defaultdict(lambda: collections.defaultdict(int))
    places = collections.defaultdict(bool)

    for fields, count in parse(data_path):
        kind = fields.get("t", "")
        page = fields.get("page", "")
        source = fields.get("f", "")
        if kind == "covergroup":
            groups[page.split("/", 1)[1]][fields["h"]] += count
        elif kind == "toggle" or page.startswith("v_toggle/"):
            comment = fields.get("o", "")
            signal = re.sub(r"\[\d+\]", "", comment.split(":")[0])
            toggles[signal][0] += 1
            if count:
                toggles[signal][1] += 1
                continue
            for pattern, _, used in exclusions:
                if pattern.fullmatch(comment):
                    toggles[signal][2] += 1
                    used[0] += 1
                    break
            else:
                toggle_missing.append(comment)
        elif kind in ("line", "branch") or page.startswith(("v_line/", "v_branch/")):
            if not re.search(r"(^|/)rtl/", source):
                continue
            # A point is one place in the source, whatever build or parameter set it was counted in
            unit = os.path.splitext(os.path.basename(source))[0]
            if unit not in sources:
                sources[unit] = source_path(source)
            arm = "branch" if (page.startswith("v_branch/") or fields.get("o") in BRANCH_ARMS) else "line"
            places[(unit, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("o", ""), arm)] |= count > 0
        elif kind == "user" or page.startswith("v_user/"):
            continue
        else:
            fail(f"point of unknown type: {fields}")

    check_line_texts(line_exclusions, sources)
    for (unit, line, column, kind, arm), hit in sorted(places.items()):
        units[unit][arm][0] += 1
        if hit:
            units[unit][arm][1] += 1
            continue
        for exclusion in line_exclusions:
            if exclusion["unit"] == unit and exclusion["line"] == line and exclusion["kind"].fullmatch(kind):
                units[unit]["excluded"] += 1
                exclusion["used"][0] += 1
                break
        else:
            unhit[unit].append(f"{line}:{kind}")

    if not units:
        fail("no line or branch point of rtl/ in the data")
    if not toggles:
        fail("no port toggle point in the data")
    if not groups:
        fail("no functional coverage in the data")
    for pattern, reason, used in exclusions:
        if not used[0]:
            fail(f"toggle exclusion {pattern.pattern} matches no unhit point")
    for exclusion in line_exclusions:
        if not exclusion["used"][0]:
            fail(f"{exclusion['where']}: exclusion {exclusion['unit']}:{exclusion['line']} matches no unhit point")

    out = []
    status = 0
    # Coverage of a unit: hit points over its points less the excluded ones
    out.append("Line and branch coverage per unit (points hit / points; excluded points have a written reason)")
    out.append(f"{'unit':22} {'lines':>11} {'branches':>11} {'excluded':>8} {'raw':>7} {'covered':>8}  status")
    all_points = [0, 0, 0]
    for unit in sorted(units):
        lines, branches, excluded = units[unit]["line"], units[unit]["branch"], units[unit]["excluded"]
        total = lines[0] + branches[0]
        hit = lines[1] + branches[1]
        all_points = [a + b for a, b in zip(all_points, (total, hit, excluded))]
        percent = 100.0 * hit / (total - excluded) if total > excluded else 100.0
        ok = percent >= LINE_TARGET
        status |= 0 if ok else 1
        branch_text = f"{branches[1]}/{branches[0]}" if branches[0] else "-"
        out.append(f"{unit:22} {lines[1]:>5}/{lines[0]:<5} {branch_text:>11} {excluded:>8} "
                   f"{100.0 * hit / total:6.1f}% {percent:7.1f}%  {'met' if ok else 'MISSED'}")
    out.append(f"{'all units':22} {'':>11} {'':>11} {all_points[2]:>8} {100.0 * all_points[1] / all_points[0]:6.1f}% "
               f"{100.0 * all_points[1] / (all_points[0] - all_points[2]):7.1f}%")

    out.append("")
    out.append("Unhit line and branch points without an exclusion (line:kind)")
    for unit in sorted(unhit):
        out.append(f"  {unit}: {' '.join(unhit[unit])}")
    out.append("Exclusions")
    for exclusion in line_exclusions:
        out.append(f"  {exclusion['unit']}:{exclusion['line']}:{exclusion['kind'].pattern} "
                   f"({exclusion['used'][0]} points): {exclusion['reason']}")

    out.append("")
    out.append("Port toggle coverage, both edges of every bit")
    out.append(f"{'port':20} {'hit':>7} {'excluded':>9} {'points':>7}")
    toggle_total = [0, 0, 0]
    for signal in sorted(toggles):
        points, hit, excluded = toggles[signal]
        toggle_total = [a + b for a, b in zip(toggle_total, (points, hit, excluded))]
        out.append(f"{signal:20} {hit:>7} {excluded:>9} {points:>7}")
    out.append(f"{'all ports':20} {toggle_total[1]:>7} {toggle_total[2]:>9} {toggle_total[0]:>7}")
    for pattern, reason, used in exclusions:
        out.append(f"  excluded {pattern.pattern} ({used[0]} points): {reason}")
    if toggle_missing:
        status |= 1
        out.append(f"  unhit and not excluded ({len(toggle_missing)}): {' '.join(toggle_missing[:40])}")

    out.append("")
    out.append("Functional coverage (covergroup bins, crosses included)")
    bins_total = [0, 0]
    missing = []
    for group in sorted(groups):
        bins = groups[group]
        hit = sum(1 for count in bins.values() if count)
        bins_total[0] += len(bins)
        bins_total[1] += hit
        out.append(f"{group:32} {hit:>4}/{len(bins):<4} {100.0 * hit / len(bins):6.1f}%")
        missing += [name for name, count in sorted(bins.items()) if not count]
    out.append(f"{'all groups':32} {bins_total[1]:>4}/{bins_total[0]:<4} "
               f"{100.0 * bins_total[1] / bins_total[0]:6.1f}%")
    out.append("Missing bins:")
    out += [f"  {name}" for name in missing]

    text = "\n".join(out) + "\n"
    with open(output_path, "w", encoding="utf-8") as report:
        report.write(text)
    sys.stdout.write(text)
    sys.stdout.flush()
    print(f"coverage: {'all line and branch and toggle targets met' if status == 0 else 'targets MISSED'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
