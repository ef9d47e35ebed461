import argparse
import collections
import re
import sys

TARGET = 90.0
SOURCE = "rtl/"
KINDS = ("line", "branch", "both", "function", "block")

# Cover points of the test plan and the bound cover properties that count them
PLAN = [
    ("every rate-matching mode on both links", r"cfec_cover_codecon\.c_(dl|ul)_", 6),
    ("N from 32 to 1,024", r"cfec_cover_codecon\.c_n\d+$", 6),
    ("every status code of this release",
     r"cfec_cover_cpl\.c_(?!ring_)\w+$", 12),
    ("a completion ring that is full", r"cfec_cover_cpl\.c_ring_full$", 1),
    ("a completion ring that wraps", r"cfec_cover_cpl\.c_ring_wrap$", 1),
    ("a stale stream frame", r"cfec_cover_stream\.c_stale_frame$", 1),
    ("a lost frame, or a frame ahead of the waiting job", r"cfec_cover_stream\.c_frame_ahead$", 1),
    ("two passing paths of equal metric", r"cfec_cover_select\.c_equal_metric$", 1),
    ("every rate-matching mode on both links through the encoder",
     r"cfec_cover_records\.c_enc_(dl|ul)_", 6),
    ("N from 32 to 1,024 through the encoder", r"cfec_cover_records\.c_enc_n\d+$", 6),
    ("records of every kind held by a full completion ring", r"cfec_cover_records\.c_full_", 5),
    ("records of every kind after the completion ring wraps", r"cfec_cover_records\.c_wrap_", 5),
    ("a path that passes on an RNTI that was not sent", r"cfec_cover_records\.c_other_rnti", 2),
    ("blind descriptors of 1, 2 to 63 and 64 candidates, and a table read failing on entry 0",
     r"cfec_cover_records\.c_blind_", 4),
    ("segmented jobs at both thresholds, and one-block jobs one below each",
     r"cfec_cover_records\.c_(seg_at|one_block)_", 5),
    ("segmented jobs with odd and even A, odd E, from the stream and with either block failing",
     r"cfec_cover_records\.c_seg_(odd|even|stream|block)", 6),
    ("segmented encode jobs with odd and even A and odd E", r"cfec_cover_records\.c_seg_encode_", 3),
]


class Unparsed(Exception):
    pass


def read_data(path):
    """Hit counts of rtl/ lines and branches and of user cover points, merged over instances."""
    lines = collections.defaultdict(lambda: collections.Counter())
    branches = collections.defaultdict(lambda: collections.Counter())
    points = collections.Counter()
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '\x01(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise Unparsed("%s:%d" % (path, number))
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01"))
            count = int(match.group(2))
            kind = fields.get("t")
            source = fields.get("f", "")
            if kind == "user":
                hierarchy = fields.get("h", "")
                label = hierarchy.split(".u_cover.", 1)[-1]
                module = fields.get("page", "").split("/")[-1].split("__")[0]
                points["%s.%s" % (module, label)] += count
                continue
            if not source.startswith(SOURCE):
                continue
            if kind not in ("line", "branch"):
                raise Unparsed("%s:%d: coverage type %s" % (path, number, kind))
            # A line counts once any point whose span holds it is hit. An empty else has no span.
            for span in fields.get("S", fields["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    lines[source][line] += count
            # Case items are line points in Verilator and count as branches here too
            if kind == "branch" or fields.get("o") == "case":
                key = (int(fields["l"]), int(fields["n"]), fields.get("o"))
                branches[source][key] += count
    return lines, branches, points


def read_exclusions(path):
    """Rows of file, kind, pattern and reason."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in re.split(r"\s+\|\s+", text)]
            if len(parts) != 4 or parts[1] not in KINDS or not parts[2] or not parts[3]:
                raise Unparsed("%s:%d: need file | %s | pattern | reason"
                               % (path, number, ", ".join(KINDS)))
            rows.append({"where": "%s:%d" % (path, number), "file": parts[0], "kind": parts[1],
                         "pattern": re.compile(parts[2]), "reason": parts[3], "used": 0})
    return rows


def excluded_lines(rows, source, text):
    """Line numbers of one file taken out of the line and of the branch figures."""
    out = {"line": set(), "branch": set()}
    for row in rows:
        if row["file"] != source:
            continue
        numbers = set()
        if row["kind"] == "function":
            header = re.compile(r"^\s*function\b.*\b(%s)\s*\(" % row["pattern"].pattern)
            inside = False
            for number, line in enumerate(text, 1):
                inside = inside or bool(header.search(line))
                if inside:
                    numbers.add(number)
                    inside = not re.match(r"^\s*endfunction\b", line)
        elif row["kind"] == "block":
            header = re.compile(r"\bbegin\s*:\s*(%s)\b" % row["pattern"].pattern)
            inside = False
            for number, line in enumerate(text, 1):
                code = line.split("//")[0]
                if not inside:
                    match = header.search(code)
                    if not match:
                        continue
                    inside, depth, code = True, 0, code[match.start():]
                numbers.add(number)
                for token in re.findall(r"\b(begin|end)\b", code):
                    depth += 1 if token == "begin" else -1
                    if not depth:
                        inside = False
                        break
        else:
            numbers = {n for n, line in enumerate(text, 1) if row["pattern"].search(line)}
        row["used"] += len(numbers)
        for kind in ("line", "branch"):
            if row["kind"] in (kind, "both", "function", "block"):
                out[kind] |= numbers
    return out


def read_list(path):
    """RTL files named by a file list, one a line."""
    with open(path) as handle:
        names = [text.strip() for text in handle]
    return [name for name in names if name.endswith(".sv") and name.startswith(SOURCE)]


def has_processes(text):
    """Whether a file holds a module with an always block, which Verilator gives line points."""
    module = any(re.match(r"^\s*module\b", line) for line in text)
    process = any(re.match(r"^\s*always\w*\b", line) for line in text)
    return module and process


def spans(numbers):
    """Compact ranges of sorted line numbers."""
    result = []
    for number in sorted(numbers):
        if result and number == result[-1][1] + 1:
            result[-1][1] = number
        else:
            result.append([number, number])
    return ", ".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in result)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--filelist", required=True)
    args = parser.parse_args()

    failed = False
    try:
        lines, branches, points = read_data(args.data)
        rows = read_exclusions(args.exclusions)
        listed = read_list(args.filelist)
    except (OSError, ValueError, KeyError, re.error, Unparsed) as error:
        print("FAIL coverage_report (%s)" % error)
        return 1

    sources = sorted(name for name in set(lines) | set(branches) if name.startswith(SOURCE))
    if not sources:
        print("FAIL coverage_report (no %s file in %s)" % (SOURCE, args.data))
        return 1

    # PER MODULE
    table = []
    gaps = {}
    totals = [0, 0, 0, 0, 0, 0]
    for source in sources:
        try:
            with open(source) as handle:
                text = handle.read().split("\n")
        except OSError as error:
            print("FAIL coverage_report (%s)" % error)
            return 1
        skip = excluded_lines(rows, source, text)
        line_hits = {n: c for n, c in lines[source].items() if n not in skip["line"]}
        branch_hits = {k: c for k, c in branches[source].items() if k[0] not in skip["branch"]}
        figures = (sum(1 for c in line_hits.values() if c), len(line_hits),
                   sum(1 for c in branch_hits.values() if c), len(branch_hits),
                   len(set(lines[source]) & skip["line"]),
                   len([k for k in branches[source] if k[0] in skip["branch"]]))
        totals = [a + b for a, b in zip(totals, figures)]
        table.append((source, figures))
        gaps[source] = (sorted(n for n, c in line_hits.items() if not c),
                        sorted({k[0] for k, c in branch_hits.items() if not c}))

    report = ["%-34s %15s %8s %15s %8s %9s" % ("module", "lines", "%", "branches", "%",
                                                  "excluded")]
    for source, (lh, lt, bh, bt, lx, bx) in table:
        report.append("%-34s %7d of %5d %7.1f %7d of %5d %7.1f %4d / %d" % (
            source[len(SOURCE):-3], lh, lt, percent(lh, lt), bh, bt, percent(bh, bt), lx, bx))
    lh, lt, bh, bt, lx, bx = totals
    report.append("%-34s %7d of %5d %7.1f %7d of %5d %7.1f %4d / %d" % (
        "total", lh, lt, percent(lh, lt), bh, bt, percent(bh, bt), lx, bx))

    # FILES WITHOUT POINTS
    # A module that no run builds has no points and would drop out of the totals unseen, so it
    # must have an exclusion row. Packages and modules without a process have no line points.
    report.append("")
    report.append("Files of %s without coverage points" % args.filelist)
    for source in listed:
        if source in sources:
            continue
        try:
            with open(source) as handle:
                text = handle.read().split("\n")
        except OSError as error:
            print("FAIL coverage_report (%s)" % error)
            return 1
        excluded = excluded_lines(rows, source, text)
        if not has_processes(text):
            report.append("%s (package, or module without an always block)" % source)
        elif excluded["line"]:
            report.append("%s (not built in any run, excluded)" % source)
        else:
            report.append("%s (not built in any run)" % source)
            print("FAIL coverage_report (%s holds always blocks but no run builds it)" % source)
            failed = True

    # UNCOVERED LINES
    report.append("")
    report.append("Uncovered lines and branch lines, lowest line coverage first")
    for source, figures in sorted(table, key=lambda row: percent(row[1][0], row[1][1])):
        missed_lines, missed_branches = gaps[source]
        if missed_lines or missed_branches:
            report.append("%s" % source)
            report.append("  lines:    %s" % (spans(missed_lines) or "-"))
            report.append("  branches: %s" % (spans(missed_branches) or "-"))

    # EXCLUSIONS
    report.append("")
    report.append("Exclusions")
    for row in rows:
        report.append("%s %s %s: %d lines, %s" % (row["file"], row["kind"], row["pattern"].pattern,
                                                 row["used"], row["reason"]))
        if row["used"] == 0:
            print("FAIL coverage_exclusions (%s matches no line of %s)" % (row["where"],
                                                                          row["file"]))
            failed = True

    # COVER POINTS
    report.append("")
    report.append("Cover points of the test plan")
    missed_items = []
    for item, pattern, expected in PLAN:
        matched = {name: count for name, count in points.items() if re.search(pattern, name)}
        if len(matched) != expected:
            print("FAIL coverage_points (%d points for \"%s\", %d expected)"
                  % (len(matched), item, expected))
            failed = True
        missed = sorted(name for name, count in matched.items() if not count)
        if missed or not matched:
            missed_items.append(item)
        report.append("%-4s %s (%d of %d)" % ("miss" if missed or not matched else "hit", item,
                                            len(matched) - len(missed), len(matched)))
        for name, count in sorted(matched.items()):
            report.append("       %-60s %d" % (name, count))

    with open(args.report, "w") as handle:
        handle.write("\n".join(report) + "\n")

    for name, hit, total in (("lines", lh, lt), ("branches", bh, bt)):
        value = percent(hit, total)
        if total and value >= TARGET:
            print("PASS coverage_%s (%.1f%%, %d of %d)" % (name, value, hit, total))
        else:
            print("FAIL coverage_%s (%.1f%%, %d of %d, target %.0f%%)"
                  % (name, value, hit, total, TARGET))
            failed = True
    if missed_items:
        print("FAIL coverage_points (missed: %s)" % "; ".join(missed_items))
        failed = True
    else:
        print("PASS coverage_points (%d items)" % len(PLAN))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
