#!/usr/bin/env python3
# =============================================================================
# coverage.py : Check merged Verilator coverage of the RTL
# =============================================================================
import argparse
import collections
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402

WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_MACRO = re.compile(r"`PYL_COVER\(\s*(\w+)")

# RTL measured, by file list, each from its own benches. A file in two lists is
# measured once, in the first, from that list's benches.
MEASURED_LISTS = [("rtl/pyl_link.f", "link"), ("rtl/pyl_tl.f", "tl")]
TL_BENCH = re.compile(r"^tl(_|$)")
WAIVER_LINE = re.compile(r'^(\S+)\s+(\S+)\s+"((?:[^"\\]|\\.)*)"\s+(\S.*)$')

RECORD = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")
DATA_TITLE = "# SystemC::Coverage-3"


# =============================================================================
# Merged data
# =============================================================================
def read_points(path, errors):
    """Returns {(file, line, column, type, comment): count} of the RTL, each
    point summed over the instances that verilator_coverage keeps apart."""
    points = collections.defaultdict(int)
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text == DATA_TITLE:
            continue
        match = RECORD.match(text)
        if not match:
            errors.append(f"{path.name}:{number}: unparsed line: {text[:60]!r}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if RTL_FILE.match(fields.get("f", "")):
            key = (fields["f"], int(fields.get("l", 0)), int(fields.get("n", 0)),
                   fields.get("t"), fields.get("o"))
            points[key] += int(match.group(2))
    return points


def stale_sources(build, benches):
    """RTL files edited after the bench built from them, as Verilator lists
    the files it read in its dependency file."""
    changed = set()
    for bench in benches:
        obj = build / bench.name / "obj"
        built = (obj / "sim").stat().st_mtime if (obj / "sim").exists() else 0
        for name in " ".join(p.read_text() for p in obj.glob("*__ver.d")).split():
            path = pathlib.Path(name)
            relative = os.path.relpath(path, ROOT) if path.is_absolute() else name
            if RTL_FILE.match(relative) and (ROOT / relative).exists() \
                    and (ROOT / relative).stat().st_mtime > built:
                changed.add(relative)
    return changed


# =============================================================================
# Waivers
# =============================================================================
def read_waivers(errors):
    waivers = []
    if not WAIVERS.exists():
        errors.append(f"{WAIVERS.relative_to(ROOT)} is missing")
        return waivers
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = WAIVER_LINE.match(text)
        if not match:
            errors.append(f"coverage_waivers.txt:{number}: "
                          "expected <file> <kind> \"<text>\" <reason>")
            continue
        name, kind, pattern, reason = match.groups()
        waivers.append({"where": f"coverage_waivers.txt:{number}", "file": name, "kind": kind,
                        "text": pattern.replace('\\"', '"'), "reason": reason, "used": 0})
    return waivers


def locate(waiver, sources):
    """Returns the first and last source line a waiver covers, or an error."""
    lines = sources.get(waiver["file"])
    if lines is None:
        return None, f"{waiver['where']}: {waiver['file']} is not an RTL file"
    if waiver["kind"] == "cover":
        found = [n for n, t in enumerate(lines, 1)
                 if re.search(rf"`PYL_COVER\(\s*{re.escape(waiver['text'])}\b", t)]
    else:
        found = [n for n, t in enumerate(lines, 1) if waiver["text"] in t]
    if len(found) != 1:
        return None, (f"{waiver['where']}: \"{waiver['text']}\" matches {len(found)} lines of "
                      f"{waiver['file']}, expected one")
    first = last = found[0]
    if waiver["kind"] == "function":
        ends = [n for n in range(first, len(lines) + 1) if "endfunction" in lines[n - 1]]
        if not ends:
            return None, f"{waiver['where']}: no endfunction after {waiver['file']}:{first}"
        last = ends[0]
    return (first, last), None


def waived(name, line, kind, label, waivers, places):
    for waiver, place in zip(waivers, places):
        if place is None or waiver["file"] != name or not place[0] <= line <= place[1]:
            continue
        if waiver["kind"] == "cover":
            if kind == "user" and label == waiver["text"]:
                return waiver
        elif kind != "user" and waiver["kind"] in ("function", kind, label):
            return waiver
    return None


# =============================================================================
# Report
# =============================================================================
def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}%" if total else "      -"


def list_of(bench):
    return "tl" if TL_BENCH.match(bench.name) else "link"


def measure(label, names, data_files, waivers, places, sources, args, build):
    """Merges the data of one list's benches and checks that list's files.
    Returns the report lines and the errors."""
    errors = []
    merged = build / "merged.dat"
    annotate = build / "annotate"
    build.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    shutil.rmtree(annotate, ignore_errors=True)
    for tool, output in ((["--write", str(merged), *data_files], merged),
                         (["--annotate", str(annotate), "--annotate-all", "--annotate-points",
                           "--annotate-min", "1", str(merged)], annotate)):
        result = subprocess.run(["verilator_coverage", *tool], cwd=ROOT,
                                stdout=subprocess.DEVNULL)
        if result.returncode != 0 or not output.exists():
            return [], [f"{label}: verilator_coverage {tool[0]} failed"]

    # Points of this list's files
    points = read_points(merged, errors)
    measured = {key[0] for key in points}
    stale = sorted(name for name in measured if name not in sources)
    if stale:
        errors.append("coverage data of files no longer in rtl/: " + " ".join(stale))
    measured &= names

    # Line/block and branch totals per file
    table = {name: {"line": [0, 0], "branch": [0, 0], "waived": 0} for name in sorted(names)}
    uncovered, waived_hit = [], []
    for key, count in points.items():
        name, line, _, kind, tag = key
        if kind not in ("line", "branch") or name not in table:
            continue
        waiver = waived(name, line, kind, tag, waivers, places)
        if waiver:
            waiver["used"] += 1
            table[name]["waived"] += 1
            if count:
                waived_hit.append((key, count, waiver["where"]))
            continue
        table[name][kind][1] += 1
        if count:
            table[name][kind][0] += 1
        else:
            uncovered.append(key)

    # A run of some benches leaves other files without data, so they are not checked
    for waiver, place in zip(waivers, places):
        if waiver["file"] not in names or (args.benches and waiver["file"] not in measured):
            continue
        if place is not None and not waiver["used"] and waiver["kind"] != "cover":
            errors.append(f"{waiver['where']}: no coverage point on {waiver['file']}:{place[0]}")

    report = [f"{'file':28} {'line/block':>20} {'branch':>20} {'waived':>7}"]
    total = {"line": [0, 0], "branch": [0, 0], "waived": 0}
    for name, row in table.items():
        cells = []
        for kind in ("line", "branch"):
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:5d}/{count:<5d} {percent(hit, count)}")
        total["waived"] += row["waived"]
        if row["line"][1] or row["branch"][1] or row["waived"]:
            report.append(f"{name:28} {cells[0]:>20} {cells[1]:>20} {row['waived']:7d}")
        else:
            report.append(f"{name:28} {'no points':>20}")
    cells = [f"{total[k][0]:5d}/{total[k][1]:<5d} {percent(*total[k])}" for k in ("line", "branch")]
    report.append(f"{'total ' + label:28} {cells[0]:>20} {cells[1]:>20} {total['waived']:7d}")

    # Cover points, every PYL_COVER of the list's files
    hits = collections.defaultdict(int)
    for (name, _, _, kind, tag), count in points.items():
        if kind == "user":
            hits[(name, tag)] += count
    covers = []
    for name in sorted(names):
        for number, text in enumerate(sources[name], 1):
            covers.extend((name, number, m.group(1)) for m in COVER_MACRO.finditer(text))
    width = max([len(f"{n}:{l} {c}") for n, l, c in covers] + [11])
    report.append("")
    report.append(f"{'cover point':{width}} {'hits':>10}")
    missed = []
    for name, number, tag in covers:
        if args.benches and name not in measured:
            continue
        count = hits.get((name, tag))
        waiver = waived(name, number, "user", tag, waivers, places)
        status = ""
        if not count and waiver:
            waiver["used"] += 1
            status = f"  waived, {waiver['where']}"
        elif not count:
            status = "  MISSED" if count is not None else "  MISSED, not elaborated in any bench"
            missed.append(f"{name}:{number} {tag}")
        report.append(f"{name + ':' + str(number) + ' ' + tag:{width}} {count or 0:10d}{status}")

    # Uncovered points with their source text
    with open(build / "uncovered.txt", "w") as handle:
        for name, line, column, kind, tag in sorted(uncovered):
            text = sources[name][line - 1].strip() if line <= len(sources[name]) else ""
            handle.write(f"{name}:{line}:{column} {kind}/{tag}  {text}\n")
    with open(build / "waived_hit.txt", "w") as handle:
        for (name, line, column, kind, tag), count, where in waived_hit:
            handle.write(f"{name}:{line}:{column} {kind}/{tag} hit {count} times, {where}\n")

    # Verdict of the list
    for kind in ("line", "branch"):
        hit, count = total[kind]
        if not count or 100.0 * hit / count < args.threshold:
            errors.append(f"{label} RTL {kind} coverage {percent(hit, count).strip()} is below "
                          f"{args.threshold:g}%")
    errors.extend(f"cover point never hit: {m}" for m in missed)
    report.append("")
    report.append(f"uncovered points: {len(uncovered)}, listed in "
                  f"{os.path.relpath(build / 'uncovered.txt', ROOT)}")
    report.append(f"waived points that were hit: {len(waived_hit)}, listed in "
                  f"{os.path.relpath(build / 'waived_hit.txt', ROOT)}")
    report.append(f"annotated sources: {os.path.relpath(annotate, ROOT)}")
    return report, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench folders, default: all")
    parser.add_argument("--build", default="build/cov")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--jobs", type=int, help="passed on to run_tests.py")
    parser.add_argument("--report-only", action="store_true",
                        help="use the data files of the last run")
    args = parser.parse_args()

    build = ROOT / args.build
    errors = []

    benches = [ROOT / b for b in args.benches] if args.benches else (
        sorted((ROOT / "dv" / "unit").glob("*/tests.txt"))
        + sorted((ROOT / "dv").glob("*/tests.txt")))
    benches = [b.parent if b.name == "tests.txt" else b for b in benches]

    # Runs
    if not args.report_only:
        command = [sys.executable, "-u", str(ROOT / "dv" / "scripts" / "run_tests.py"),
                   "--coverage", "--build", args.build,
                   *(["--jobs", str(args.jobs)] if args.jobs else []),
                   *(str(b.relative_to(ROOT)) for b in benches)]
        print("+ " + " ".join(command[1:]), flush=True)
        if subprocess.run(command, cwd=ROOT).returncode != 0:
            errors.append("run_tests.py reported failing runs")

    # Data of every run by list, a known failure may leave none
    known = run_tests.read_known()
    data_files = collections.defaultdict(list)
    for bench in benches:
        for name, _ in run_tests.read_tests(bench, set()):
            data = build / bench.name / "coverage" / f"{name}.dat"
            key = f"{bench.relative_to(ROOT / 'dv')}/{name}"
            if data.exists():
                data_files[list_of(bench)].append(str(data))
            elif key in known:
                print(f"note: no coverage data from known failure {key}")
            else:
                errors.append(f"no coverage data from {key}")

    # Files of each list, a shared file only in the first
    sources = {f"rtl/{p.name}": p.read_text().splitlines() for p in sorted((ROOT / "rtl").glob("*.sv"))}
    owned = {}
    for filelist, label in MEASURED_LISTS:
        for line in (ROOT / filelist).read_text().split():
            if RTL_FILE.match(line) and line in sources:
                owned.setdefault(line, label)

    # Waivers
    waivers = read_waivers(errors)
    places = []
    for waiver in waivers:
        place, error = locate(waiver, {n: t for n, t in sources.items() if n in owned})
        places.append(place)
        if error:
            errors.append(error)

    # Each list from its own benches
    report = []
    for filelist, label in MEASURED_LISTS:
        names = {n for n, owner in owned.items() if owner == label}
        if not data_files[label]:
            if args.benches:
                report.append(f"{filelist}: no bench of this list was run, not checked")
            else:
                errors.append(f"{filelist}: no coverage data")
            report.append("")
            continue
        report.append(f"{filelist}, from the benches of {label}")
        lines, list_errors = measure(label, names, data_files[label], waivers,
                                     places, sources, args, build / pathlib.Path(filelist).stem)
        report.extend(lines)
        report.append("")
        errors.extend(list_errors)

    # Line numbers of the data hold only for the sources each bench was built from
    changed = stale_sources(build, benches)
    if changed:
        errors.append("changed since the coverage build, run again: " + " ".join(sorted(changed)))

    # Verdict
    report.extend(f"FAIL coverage: {e}" for e in errors)
    report.append("PASS coverage" if not errors else f"{len(errors)} coverage check(s) failed")
    build.mkdir(parents=True, exist_ok=True)
    (build / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
