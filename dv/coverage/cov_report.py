#!/usr/bin/env python3
"""Merge Verilator coverage data of the RTL, apply the exclusions and check the targets."""

import argparse
import glob
import os
import re
import sys

TARGET = 0.90
KINDS = {"line", "branch", "if", "else", "cover", "region", "file"}
POINT_TYPES = {"line", "branch", "user", "covergroup"}
UNREACHABLE_CODES = {"ErrLastPos"}

COVER_ACCESS = re.compile(
    r"^cover: reads outstanding (\d+), writes outstanding (\d+), "
    r"interleaved read beats (\d+), error responses (\d+) read (\d+) write$")
COVER_RDO = re.compile(
    r"^cover: reads outstanding (\d+), writes outstanding (\d+), saved-set reads (\d+), "
    r"error responses (\d+) read (\d+) write$")
COVER_RESPONSES = re.compile(
    r"^cover: responses ok (\d+) aborted (\d+) ended (\d+), double context writes (\d+), "
    r"on one context (\d+), completion codes((?: [0-9a-fA-F]{2}:\d+)*)$")


class Check:
    def __init__(self):
        self.failures = []

    def fail(self, message):
        self.failures.append(message)


def read_results(paths, check):
    runs = []
    for path in paths:
        if not os.path.isfile(path):
            check.fail(f"{path}: no result")
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
        name = os.path.splitext(os.path.basename(path))[0]
        passed = len(lines) == 1 and lines[0] == f"PASS {name}"
        if not passed:
            check.fail(f"{path}: {lines[0] if lines else 'empty result'}")
        runs.append((path, passed))
    return runs


def parse_key(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            return None
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields


def read_data(path, root, check):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        check.fail(f"{path}: not a Verilator coverage file")
        return points
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        fields = parse_key(match.group(1)) if match else None
        if fields is None or not {"f", "l", "t"} <= fields.keys():
            check.fail(f"{path}:{number}: unparsed line")
            continue
        source = fields["f"]
        if os.path.isabs(source):
            source = os.path.relpath(source, root)
        fields["f"] = os.path.normpath(source)
        points.append((fields, int(match.group(2))))
    return points


def build_of(result):
    """The build a run belongs to: dec or enc for top-level runs, the unit for unit runs."""
    folder = os.path.basename(os.path.dirname(result))
    for prefix in ("top-", "unit-"):
        if folder.startswith(prefix):
            return folder[len(prefix):]
    return folder


def merge(runs, check):
    """Sum counts over runs and instances; a point is its file, line, column, type and name.

    Covergroup bins of the testbench are kept apart per build, so that each variant must
    reach its own bins."""
    merged = {}
    root = os.getcwd()
    for result, _ in runs:
        data = result[:-len(".res")] + ".dat"
        if not os.path.isfile(data):
            check.fail(f"{data}: no coverage data")
            continue
        for fields, count in read_data(data, root, check):
            kind = fields["t"]
            if kind not in POINT_TYPES:
                check.fail(f"{data}: point of unknown type {kind} at {fields['f']}:{fields['l']}")
                continue
            build = build_of(result) if kind == "covergroup" else ""
            if build:
                fields = dict(fields, build=build)
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind,
                   fields.get("o", ""), fields.get("bin", ""), build)
            if key in merged:
                merged[key][1] += count
            else:
                merged[key] = [fields, count]
    return merged


def normalize(text):
    return " ".join(text.split())


def read_exclusions(folder, check):
    entries = []
    paths = sorted(glob.glob(os.path.join(folder, "*.excl")))
    for path in paths:
        reason = []
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle.read().splitlines(), start=1):
                where = f"{path}:{number}"
                if not line.strip():
                    reason = []
                    continue
                if line.startswith("#"):
                    reason.append(line[1:].strip())
                    continue
                parts = line.split(None, 2)
                if len(parts) < 2 or parts[1] not in KINDS:
                    check.fail(f"{where}: unparsed exclusion")
                    continue
                if not reason:
                    check.fail(f"{where}: exclusion without a reason")
                    continue
                source, occurrence = parts[0], None
                if "#" in source:
                    source, index = source.split("#", 1)
                    occurrence = int(index) if index.isdigit() else 0
                text = normalize(parts[2]) if len(parts) > 2 else ""
                if (parts[1] == "file") != (text == ""):
                    check.fail(f"{where}: a file exclusion takes no text, others need one")
                    continue
                entries.append({
                    "where": where, "file": os.path.normpath(source), "kind": parts[1],
                    "text": text, "occurrence": occurrence, "reason": " ".join(reason),
                    "lines": set(), "points": 0})
    return entries


def locate(entries, check):
    for entry in entries:
        if not os.path.isfile(entry["file"]):
            check.fail(f"{entry['where']}: {entry['file']} does not exist")
            continue
        if entry["kind"] == "file":
            continue
        with open(entry["file"], encoding="utf-8", errors="replace") as handle:
            source = handle.read().splitlines()
        found = [n for n, line in enumerate(source, start=1) if normalize(line) == entry["text"]]
        if entry["occurrence"] is not None:
            index = entry["occurrence"]
            found = found[index - 1:index] if 0 < index <= len(found) else []
        if not found:
            check.fail(f"{entry['where']}: no such line in {entry['file']}")
        elif len(found) > 1:
            check.fail(f"{entry['where']}: the line occurs at {found}, choose one with #n")
        elif entry["kind"] == "region":
            # a region runs from its line to the next `endif
            last = next((n for n in range(found[0] + 1, len(source) + 1)
                         if normalize(source[n - 1]) == "`endif"), None)
            if last is None:
                check.fail(f"{entry['where']}: no `endif after the region's line")
            else:
                entry["lines"] = set(range(found[0], last + 1))
        else:
            entry["lines"] = set(found)


def excluded_by(entry, fields):
    if fields["f"] != entry["file"]:
        return False
    if entry["kind"] == "file":
        return True
    if int(fields["l"]) not in entry["lines"]:
        return False
    kind, name = fields["t"], fields.get("o", "")
    return {
        "line": kind == "line",
        "branch": kind == "branch",
        "if": kind == "branch" and name != "else",
        "else": kind == "branch" and name == "else",
        "cover": kind in ("user", "covergroup"),
        "region": True,
    }[entry["kind"]]


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "."


def built_sources(runs):
    sources = set()
    for folder in {os.path.dirname(result) for result, _ in runs}:
        for listing in glob.glob(os.path.join(folder, "*__verFiles.dat")):
            with open(listing, encoding="utf-8", errors="replace") as handle:
                for line in handle:
                    match = re.match(r'^S .*"(.*)"\s*$', line)
                    if match:
                        path = match.group(1)
                        if os.path.isabs(path):
                            path = os.path.relpath(path, os.getcwd())
                        sources.add(os.path.normpath(path))
    return sources


def error_codes(package, check):
    try:
        with open(package, encoding="utf-8") as handle:
            text = handle.read()
    except OSError:
        check.fail(f"{package}: cannot be read")
        return {}
    match = re.search(r"typedef\s+enum[^{]*\{([^}]*)\}\s*slp_err_e\s*;", text)
    if not match:
        check.fail(f"{package}: no slp_err_e")
        return {}
    codes = {}
    for name, value in re.findall(r"(\w+)\s*=\s*\d+'h([0-9a-fA-F]+)", match.group(1)):
        codes[int(value, 16)] = name
    if not codes:
        check.fail(f"{package}: slp_err_e holds no codes")
    return codes


def check_rdo_lines(log, check):
    if not os.path.isfile(log):
        return
    with open(log, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle.read().splitlines(), start=1):
            if line.startswith("cover:") and not COVER_RDO.match(line):
                check.fail(f"{log}:{number}: unparsed cover line")


def cover_points(runs, codes, check):
    variants = {}
    for result, _ in runs:
        folder = os.path.basename(os.path.dirname(result))
        if not folder.startswith("top-"):
            continue
        variant = folder[len("top-"):]
        if variant.startswith("rdo"):
            # slp_rdo's test plan points are covergroup bins; its log line must still parse
            check_rdo_lines(result[:-len(".res")] + ".log", check)
            continue
        seen = variants.setdefault(variant, {
            "reads": 0, "writes": 0, "interleaved": 0, "read errors": 0, "write errors": 0,
            "ok": 0, "aborted": 0, "ended": 0, "double writes": 0, "same writes": 0,
            "codes": set()})
        log = result[:-len(".res")] + ".log"
        if not os.path.isfile(log):
            continue
        with open(log, encoding="utf-8", errors="replace") as handle:
            for number, line in enumerate(handle.read().splitlines(), start=1):
                if not line.startswith("cover:"):
                    continue
                access = COVER_ACCESS.match(line)
                responses = COVER_RESPONSES.match(line)
                if access:
                    values = [int(v) for v in access.groups()]
                    seen["reads"] = max(seen["reads"], values[0])
                    seen["writes"] = max(seen["writes"], values[1])
                    seen["interleaved"] += values[2]
                    seen["read errors"] += values[3]
                    seen["write errors"] += values[4]
                elif responses:
                    values = [int(v) for v in responses.groups()[:5]]
                    for name, value in zip(("ok", "aborted", "ended", "double writes",
                                            "same writes"), values):
                        seen[name] += value
                    for item in responses.group(6).split():
                        code, count = item.split(":")
                        if int(count) > 0:
                            seen["codes"].add(int(code, 16))
                else:
                    check.fail(f"{log}:{number}: unparsed cover line")

    rows = []
    union = {key: sum(v[key] for v in variants.values())
             for key in ("interleaved", "read errors", "write errors", "ok", "aborted", "ended",
                         "double writes", "same writes")}
    for variant in sorted(variants):
        seen = variants[variant]
        rows.append((f"eight reads and eight writes outstanding ({variant})",
                     f"{seen['reads']} and {seen['writes']}",
                     seen["reads"] >= 8 and seen["writes"] >= 8))
    rows.append(("R beats of different IDs interleaved", str(union["interleaved"]),
                 union["interleaved"] > 0))
    rows.append(("read and write error responses",
                 f"{union['read errors']} and {union['write errors']}",
                 union["read errors"] > 0 and union["write errors"] > 0))
    rows.append(("responses RspOk, RspAborted, RspEnded",
                 f"{union['ok']}, {union['aborted']}, {union['ended']}",
                 min(union["ok"], union["aborted"], union["ended"]) > 0))
    rows.append(("two context writes in a cycle, and two on one context",
                 f"{union['double writes']} and {union['same writes']}",
                 union["double writes"] > 0 and union["same writes"] > 0))
    reached = set().union(*(v["codes"] for v in variants.values())) if variants else set()
    wanted = {code for code, name in codes.items() if name not in UNREACHABLE_CODES}
    missing = sorted(wanted - reached)
    rows.append(("every completion code except ErrLastPos",
                 "missing " + ", ".join(codes[c] for c in missing) if missing else "all",
                 not missing and bool(wanted)))
    if not variants:
        check.fail("no top-level run, so no cover point of the test plan was measured")
    return rows


def read_known_misses(path, check):
    """Misses that do not fail the target: a name, a tab and the reason, one a line."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle.read().splitlines(), start=1):
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            if not reason.strip():
                check.fail(f"{path}:{number}: known miss without a reason")
                continue
            known[name.strip()] = reason.strip()
    return known


def point_name(fields):
    """Covergroup bins by build and hierarchy, cover properties by module and label."""
    if fields["t"] == "covergroup":
        return f"{fields.get('build', '')} {fields.get('h', '')}".strip()
    module = fields.get("page", "").split("/")[-1]
    label = fields.get("o", "")
    if label and label != "cover":
        return f"{module}.{label}"
    return f"{module} {fields['f']}:{fields['l']}"


def judge_misses(rows, bins, properties, known, check):
    """Every miss must be listed with its reason; a listed name must exist."""
    names = set()
    lines = []
    for name, value, hit in rows:
        names.add(name)
        if not hit:
            if name in known:
                lines.append(f"KNOWN cover point: {name} ({value}): {known[name]}")
            else:
                check.fail(f"cover point not reached: {name} ({value})")
    for kind, points in (("covergroup bin", bins), ("cover property", properties)):
        for fields, count in points:
            name = point_name(fields)
            names.add(name)
            if count > 0:
                if name in known:
                    lines.append(f"NOTE {kind} {name} is reached but listed as a known miss")
                continue
            if name in known:
                lines.append(f"KNOWN {kind}: {name}: {known[name]}")
            else:
                check.fail(f"{kind} not reached: {name}")
    for name in sorted(set(known) - names):
        check.fail(f"known miss names no cover point of this run: {name}")
    return lines


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--package", required=True)
    parser.add_argument("--rand-reset", default="2")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    check = Check()
    if args.rand_reset != "2":
        check.fail("top-level runs started from zero, not from random register values")
    runs = read_results(args.results, check)
    merged = merge(runs, check)
    entries = read_exclusions(args.exclude, check)
    locate(entries, check)

    # design points and their exclusions
    design = {key: value for key, value in merged.items() if key[0].startswith("rtl" + os.sep)}
    tallies = {}
    uncovered = []
    excluded = []
    cover_total = cover_hit = 0
    properties = []
    for key in sorted(design):
        fields, count = design[key]
        matches = [entry for entry in entries if excluded_by(entry, fields)]
        for entry in matches:
            entry["points"] += 1
        if matches:
            excluded.append((key, count, matches[0]))
            continue
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            cover_total += 1
            cover_hit += count > 0
            properties.append((fields, count))
            continue
        if kind not in ("line", "branch"):
            continue
        tally = tallies.setdefault(unit_of(key[0]), {"line": [0, 0], "branch": [0, 0]})
        tally[kind][1] += 1
        if count > 0:
            tally[kind][0] += 1
        else:
            uncovered.append(key)
    for entry in entries:
        if entry["kind"] != "file" and entry["lines"] and entry["points"] == 0:
            check.fail(f"{entry['where']}: excludes no coverage point")

    # testbench covergroups
    bins = [value for key, value in sorted(merged.items(), key=lambda item: point_name(item[1][0]))
            if key[0].startswith("dv" + os.sep) and key[3] == "covergroup"]
    if not bins:
        check.fail("no covergroup bin of the testbench was recorded")

    # every module of the design must be built by some run
    built = built_sources(runs)
    waived_files = {entry["file"] for entry in entries if entry["kind"] == "file"}
    unbuilt = []
    for path in sorted(glob.glob(os.path.join("rtl", "**", "*.sv"), recursive=True)):
        path = os.path.normpath(path)
        with open(path, encoding="utf-8", errors="replace") as handle:
            is_module = re.search(r"^\s*module\s+\w+", handle.read(), re.M) is not None
        if is_module and path not in built and path not in waived_files:
            unbuilt.append(path)
            check.fail(f"{path}: built by no coverage run")

    measured = {key[0] for key in design}
    silent = sorted(path for path in built if path.startswith("rtl" + os.sep)
                    and path.endswith(".sv") and path not in measured
                    and path not in waived_files)

    codes = error_codes(args.package, check)
    rows = cover_points(runs, codes, check)
    known = read_known_misses(os.path.join(args.exclude, "known_misses.txt"), check)
    known_lines = judge_misses(rows, bins, properties, known, check)

    # figures
    out = []
    out.append(f"{'unit':<8} {'lines':>15} {'':>6}  {'branches':>15} {'':>6}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(tallies):
        tally = tallies[unit]
        for kind in total:
            total[kind][0] += tally[kind][0]
            total[kind][1] += tally[kind][1]
        out.append(f"{unit:<8} {tally['line'][0]:>7}/{tally['line'][1]:<7} "
                   f"{percent(*tally['line'])}  {tally['branch'][0]:>7}/{tally['branch'][1]:<7} "
                   f"{percent(*tally['branch'])}")
        for kind in total:
            hit, count = tally[kind]
            if count and hit < TARGET * count:
                check.fail(f"unit {unit}: {kind} coverage {percent(hit, count).strip()} "
                           f"below {TARGET:.0%}")
    out.append(f"{'total':<8} {total['line'][0]:>7}/{total['line'][1]:<7} "
               f"{percent(*total['line'])}  {total['branch'][0]:>7}/{total['branch'][1]:<7} "
               f"{percent(*total['branch'])}")
    for kind in total:
        hit, count = total[kind]
        if count == 0:
            check.fail(f"no {kind} point of the design was measured")
        elif hit < TARGET * count:
            check.fail(f"total {kind} coverage {percent(hit, count).strip()} below {TARGET:.0%}")
    out.append(f"design cover properties: {cover_hit}/{cover_total} reached, "
               f"testbench covergroup bins: {sum(c > 0 for _, c in bins)}/{len(bins)} reached")
    if silent:
        out.append("built, but no point recorded: " + ", ".join(silent))
    out.append("")
    out.append("test plan cover points:")
    for name, value, hit in rows:
        out.append(f"  {'hit ' if hit else 'MISS'} {name}: {value}")
    out.append("")
    out.append("cover properties of the design:")
    for fields, count in sorted(properties, key=lambda item: point_name(item[0])):
        out.append(f"  {count:>10} {point_name(fields)}")
    if not properties:
        out.append("  none")
    out.append("")
    out.append("covergroup bins of the testbench:")
    for fields, count in bins:
        out.append(f"  {count:>10} {point_name(fields)}")
    out.append("")
    out.extend(known_lines)

    # detail for the annotated report
    detail = ["uncovered points of the design:"]
    sources = {}
    for key in uncovered:
        path, line = key[0], key[1]
        if path not in sources:
            with open(path, encoding="utf-8", errors="replace") as handle:
                sources[path] = handle.read().splitlines()
        text = sources[path][line - 1].strip() if line <= len(sources[path]) else ""
        name = key[4] or key[3]
        detail.append(f"  {path}:{line} {key[3]} {name}: {text}")
    detail.append("")
    detail.append("excluded points:")
    for key, count, entry in excluded:
        detail.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]} count {count}: {entry['reason']}")
    if unbuilt:
        detail.append("")
        detail.append("modules built by no run:")
        detail.extend(f"  {path}" for path in unbuilt)

    os.makedirs(args.build, exist_ok=True)
    with open(os.path.join(args.build, "rtl.dat"), "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(design):
            fields, count = design[key]
            fields = dict(fields)
            fields["h"] = fields.get("page", "").split("/")[-1] or "design"
            text = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            handle.write(f"C '{text}' {count}\n")
    with open(os.path.join(args.build, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(out + [""] + detail + [""] +
                               ["failures:"] + [f"  {f}" for f in check.failures]) + "\n")

    print("\n".join(out))
    print(f"details: {os.path.join(args.build, 'report.txt')}")
    for failure in check.failures[:40]:
        print(f"FAIL coverage: {failure}")
    if len(check.failures) > 40:
        print(f"FAIL coverage: {len(check.failures) - 40} more in report.txt")
    if check.failures:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
