#!/usr/bin/env python3
"""Draw RTL lines with shuf and append one planted fault per line to the mutant table."""
import argparse
import os
import re
import subprocess
import sys

TABLE_HEADER = ("# Deliberate test bugs. Each row is a fault planted in a copy of the RTL by\n"
                "# dv/mutants/run.sh, never in the product. Rows are only ever appended.\n"
                "id\tfile\tline\tkind\toperator\ttest\told\tnew\twaiver\n")

# Test that should catch a fault in each unit
UNIT_TESTS = {
    "emb_voq_buffer.sv": "test-voq-cells64",
    "emb_voq_free_list.sv": "test-voq-cells64",
    "emb_voq_mcast_window.sv": "test-voq-cells64",
    "emb_voq_flush.sv": "test-voq-cells64",
    "emb_voq_queues.sv": "test-voq-cells64",
    "emb_voq_link_step.sv": "test-voq-cells64",
    "emb_voq_banks.sv": "test-voq-cells64",
    "emb_voq_occupancy.sv": "test-voq-cells64",
    "lib/emb_secded_enc.sv": "test-secded",
    "lib/emb_secded_dec.sv": "test-secded",
    "emb_rb_slice.sv": "test-rb-p4",
    "emb_rb_credit.sv": "test-rb-p4",
    "emb_request_builder.sv": "test-rb-p4",
    "emb_match_engine.sv": "test-engine-p4",
    "emb_match_arbiters.sv": "test-engine-p4",
    "emb_match_pointers.sv": "test-engine-p4",
    "lib/emb_rr_arbiter.sv": "test-engine-p4",
    "emb_mcast_sched.sv": "test-mcast-p4",
    "emb_stats.sv": "test-stats-p4",
    "emb_err_log.sv": "test-stats-p4",
}
DEFAULT_TEST = "test-top-mutant"

SKIP = re.compile(r"^\s*(//|`|logic\b|input\b|output\b|localparam\b|parameter\b|typedef\b|import\b|"
                  r"module\b|endmodule|function\b|endfunction|end\b|begin\b|else\s*$|else begin|"
                  r"default:\s*;|for \(|genvar\b|\.|\)|\}|case\b|unique case|endcase|return\b)")
CONTROL = re.compile(r"\bif \(|&&|\|\||==|!=|[^<]<[^<=]|>=|<=\s*1'b|\?|valid|ready|_en\b|!")


def candidates(rtl_dir):
    """Yield (file, line number, text, kind) for every logic line of the units."""
    files = sorted(f for f in os.listdir(rtl_dir) if f.endswith(".sv") and f != "emb_pkg.sv")
    files += sorted("lib/" + f for f in os.listdir(os.path.join(rtl_dir, "lib"))
                    if f.endswith(".sv") and f not in ("emb_sram_sp.sv", "emb_rf_1r1w.sv", "emb_reset_sync.sv"))
    for name in files:
        with open(os.path.join(rtl_dir, name)) as handle:
            in_assert = False
            in_checks = False
            for number, text in enumerate(handle, 1):
                body = text.rstrip("\n")
                # Lines kept from synthesis only check the design, so a fault there is no fault
                if body.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                elif body.startswith("`endif"):
                    in_checks = False
                if in_checks:
                    continue
                if "EMB_ASSERT" in body or "EMB_COVER" in body:
                    in_assert = not body.rstrip().endswith(")") and not body.rstrip().endswith(";")
                    continue
                if in_assert:
                    in_assert = not body.rstrip().endswith(")")
                    continue
                if SKIP.match(body) or "=" not in body and "if (" not in body:
                    continue
                if "$" in body or "assert" in body:
                    continue
                # Checker and lint helper signals drive no logic, so a fault there is no fault
                if re.search(r"\b\w*(fault|unused|check)\w*\s*(\[[^]]*\])*\s*<?=", body):
                    continue
                kind = "control" if CONTROL.search(body) else "datapath"
                yield name, number, body, kind


# Fixed operator list, tried in this order from a position picked per line
OPERATORS = [
    ("invert-condition", r"if \((.*)\) begin", r"if (!(\1)) begin"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<=[^<\s]) < (?=[^<=])", " <= "),
    ("ge-to-gt", r" >= ", " > "),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("drop-not", r"!(?=[a-z(])", ""),
    ("flip-bit", r"1'b0", "1'b1"),
    ("flip-bit", r"1'b1", "1'b0"),
    ("stuck-zero", r"(^\s*(assign\s+)?[\w\[\]\.]+\s*<?=\s*)([^;]+);", r"\1'0;"),
]


def mutate(text, start):
    """Apply the first operator that fits, starting at index start of the list."""
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        # A named constant on the right may already be zero
        if name == "stuck-zero" and ("'0" in text or re.search(r"<?=\s*[A-Z][A-Z0-9_]*;", text)):
            continue
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return name, new
    return None, None


def changed_lines(rtl_dir, base):
    """Return the (file, line) pairs that were added or changed since commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", "."], cwd=rtl_dir, capture_output=True,
                          text=True, check=True).stdout
    changed, name, number = set(), None, 0
    for line in diff.splitlines():
        if line.startswith("+++ "):
            name = line[len("+++ b/rtl/"):] if line.startswith("+++ b/rtl/") else None
        elif line.startswith("@@"):
            number = int(re.match(r"@@ -\S+ \+(\d+)", line).group(1))
        elif line.startswith("+") and name is not None:
            changed.add((name, number))
            number += 1
    return changed


def blamed_lines(rtl_dir, names, revs):
    """Return the (file, line) pairs that git blame gives to a commit of one of the ranges revs."""
    commits = set()
    for rev in revs:
        commits.update(subprocess.run(["git", "rev-list", rev], cwd=rtl_dir, capture_output=True, text=True,
                                      check=True).stdout.split())
    blamed = set()
    for name in names:
        porcelain = subprocess.run(["git", "blame", "--porcelain", "--", name], cwd=rtl_dir,
                                   capture_output=True, text=True, check=True).stdout
        for match in re.finditer(r"^([0-9a-f]{40}) \d+ (\d+)", porcelain, re.MULTILINE):
            if match.group(1) in commits:
                blamed.add((name, int(match.group(2))))
    return blamed


def current_line(rtl_dir, row):
    """Find a row's line as run.sh does: its text at most 50 lines from where it was drawn."""
    name, number, old = row[1][len("rtl/"):], int(row[2]), row[6]
    path = os.path.join(rtl_dir, name)
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        found = [n for n, text in enumerate(handle, 1) if text.strip() == old and abs(n - number) <= 50]
    return (name, min(found, key=lambda n: abs(n - number))) if found else None


def pick(entries, share, random_file):
    """Shuffle the entries and mutate them in turn until share rows are made."""
    if share <= 0 or not entries:
        return []
    picked = subprocess.run(["shuf", "-n", str(share * 3), f"--random-source={random_file}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True).stdout.splitlines()
    rows = []
    for index, entry in enumerate(picked):
        name, number, body = entry.split("\t", 2)
        operator, new = mutate(body, index)
        if operator is not None:
            rows.append((name, number, operator, new, body, index))
        if len(rows) == share:
            break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="embrun")
    parser.add_argument("--files", nargs="*", help="draw only from these files of the RTL folder")
    parser.add_argument("--per-file", type=int, default=0, help="rows drawn from each of --files first")
    parser.add_argument("--since", help="draw only from lines added or changed since this commit")
    parser.add_argument("--revs", nargs="+",
                        help="draw only from lines that git blame gives to a commit of these ranges (each its own rev-list)")
    parser.add_argument("--test", help="test target of every drawn row, in place of the unit's own")
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line for line in handle
                    if line.strip() and not line.startswith(("id\t", "#"))]
    taken = {current_line(args.rtl, r.split("\t")) for r in rows}
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1

    pool = {"control": [], "datapath": []}
    changed = changed_lines(args.rtl, args.since) if args.since else None
    lines = [line for line in candidates(args.rtl) if not args.files or line[0] in args.files]
    blamed = blamed_lines(args.rtl, sorted({line[0] for line in lines}), args.revs) if args.revs else None
    for name, number, body, kind in lines:
        if changed is not None and (name, number) not in changed:
            continue
        if blamed is not None and (name, number) not in blamed:
            continue
        if (name, number) not in taken:
            pool[kind].append(f"{name}\t{number}\t{body}")

    # Draw with shuf on a fixed random source
    random_file = os.path.join(os.path.dirname(args.table) or ".", ".random-source")
    with open(random_file, "w") as handle:
        handle.write((args.seed + "\n") * 200000)
    shares = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    drawn = []

    # Take the minimum from each file first, half of it from control logic, and let a
    # file short of one kind make up the rest from the other
    for name in (args.files or []) if args.per_file else []:
        for kind, want in (("control", (args.per_file + 1) // 2), ("datapath", args.per_file // 2),
                           ("control", None), ("datapath", None)):
            if want is None:
                want = args.per_file - sum(1 for row in drawn if row[0] == name)
            entries = [e for e in pool[kind] if e.split("\t", 1)[0] == name]
            picked = pick(entries, want, random_file)
            for row in picked:
                pool[kind].remove(f"{row[0]}\t{row[1]}\t{row[4]}")
            drawn += [row + (kind,) for row in picked]
            shares[kind] -= len(picked)

    # Fill the count across all files, half from control logic and half from the datapath
    for kind in ("control", "datapath"):
        drawn += [row + (kind,) for row in pick(pool[kind], max(shares[kind], 0), random_file)]
    os.remove(random_file)

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(TABLE_HEADER)
        for name, number, operator, new, body, _, kind in drawn:
            test = args.test or UNIT_TESTS.get(name, DEFAULT_TEST)
            handle.write(f"M{next_id:02d}\trtl/{name}\t{number}\t{kind}\t{operator}\t{test}\t"
                         f"{body.strip()}\t{new.strip()}\t\n")
            next_id += 1
    print(f"draw: {len(drawn)} rows appended to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
