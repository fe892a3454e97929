#!/usr/bin/env python3
"""Per-module line and branch coverage of rtl/ from a merged Verilator coverage file."""

import argparse
import pathlib
import re
import sys

BAR = 90.0
UNITS = ["common", "l1", "xbar", "l2", "det", "mem", "ctrl", "top"]
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


def parse_points(path):
    """Every point of the file as a dict of its keys, with its count."""
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("#") and number == 1:
            continue
        match = POINT.match(text)
        if not match:
            sys.exit(f"FAIL coverage: cannot parse {path}:{number}: {text[:80]}")
        keys = {}
        for field in match.group(1).split("\001")[1:]:
            if "\002" not in field:
                sys.exit(f"FAIL coverage: cannot parse key {field!r} at {path}:{number}")
            key, value = field.split("\002", 1)
            keys[key] = value
        for key in ("f", "l", "t", "page"):
            if key not in keys:
                sys.exit(f"FAIL coverage: point without key {key} at {path}:{number}")
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def relative_file(name, root):
    name = name.replace("\\", "/")
    prefix = str(root).rstrip("/") + "/"
    if name.startswith(prefix):
        name = name[len(prefix):]
    return name


def span(point):
    """Source lines that a point's statements cover, written as 3-5,7-8."""
    covered = []
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            sys.exit(f"FAIL coverage: cannot parse span {point.get('S')!r} of {point['f']}:{point['l']}")
        covered.extend(range(int(first), int(last or first) + 1))
    return covered


def block_end(lines, first):
    """Line number of the `endif that closes the conditional opened at first."""
    depth = 0
    for index in range(first - 1, len(lines)):
        text = lines[index].strip()
        if text.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif text.startswith("`endif"):
            depth -= 1
            if depth == 0:
                return index + 1
    sys.exit(f"FAIL coverage: no `endif for line {first}")


def read_exclusions(path, root):
    """Excluded line ranges as (file, first, last, reason, rule line).

    A rule names a file or a glob of files, the text of its first line, the
    number of lines it spans, endif (through the closing `endif) or none (a
    file that must hold no points at all), and the reason. In a single file
    the text must be found exactly once.
    """
    rules = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split(" | ")]
        if len(fields) != 4 or not all(fields) or not (fields[2].isdigit() or fields[2] in ("endif", "none")):
            sys.exit(f"FAIL coverage: exclusion {path.name}:{number} needs file | text | lines | reason")
        pattern, anchor, extent, reason = fields
        sources = sorted(root.glob(pattern))
        if not sources:
            sys.exit(f"FAIL coverage: exclusion {path.name}:{number} names no file ({pattern})")
        for source in sources:
            lines = source.read_text().splitlines()
            starts = [index for index, line in enumerate(lines, 1) if line.strip() == anchor]
            if len(sources) == 1 and len(starts) != 1:
                sys.exit(f"FAIL coverage: exclusion {path.name}:{number} text found {len(starts)} times in {pattern}")
            for first in starts:
                if extent == "none":
                    first, last = 0, 0
                elif extent == "endif":
                    last = block_end(lines, first)
                else:
                    last = first + int(extent) - 1
                rules.append((str(source.relative_to(root)), first, last, reason, number))
    return rules


def read_known(path):
    """Cover points that no test reaches yet, each with its reason."""
    known = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        name, separator, reason = (part.strip() for part in text.partition("|"))
        if not separator or not name or not reason:
            sys.exit(f"FAIL coverage: {path.name}:{number} needs cover point | reason")
        known[name] = reason
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--runs", type=int, default=0)
    parser.add_argument("--missed", action="store_true", help="list every line and branch not hit")
    parser.add_argument("data", type=pathlib.Path)
    arguments = parser.parse_args()
    root = arguments.root.resolve()

    points = parse_points(arguments.data)
    rules = read_exclusions(arguments.exclusions, root)
    excluded = {}
    empty = {}
    for name, first, last, _, number in rules:
        if first == 0:
            empty[name] = number
        for line in range(first, last + 1):
            excluded[(name, line)] = number
    rules_used = set()

    # Branches by point, lines by source line, both merged over instances and builds
    branches = {}
    lines = {}
    covers = {}
    for point in points:
        name = relative_file(point["f"], root)
        kind = point["t"]
        if kind == "user":
            label = point["page"].split("/", 1)[1] + "." + point.get("o", "")
            covers[label] = covers.get(label, 0) + point["count"]
            continue
        if not name.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            sys.exit(f"FAIL coverage: point of unknown type {kind} at {name}:{point['l']}")
        line = int(point["l"])
        if (name, line) in excluded:
            rules_used.add(excluded[(name, line)])
            continue
        if kind == "branch" or point.get("o") == "case":
            key = (name, line, point.get("n", ""), point.get("o", ""))
            branches[key] = branches.get(key, 0) + point["count"]
        if kind == "line" or "S" in point:
            for covered in span(point):
                if (name, covered) in excluded:
                    rules_used.add(excluded[(name, covered)])
                    continue
                lines[(name, covered)] = max(lines.get((name, covered), 0), point["count"])

    failed = False
    if arguments.missed:
        for name, line in sorted(key for key, count in lines.items() if count == 0):
            print(f"missed line {name}:{line}")
        for name, line, column, comment in sorted(key for key, count in branches.items() if count == 0):
            print(f"missed branch {name}:{line}:{column} {comment}")

    # Tallies per module, unit and whole
    tally = {}
    for (name, _), count in lines.items():
        entry = tally.setdefault(name, [0, 0, 0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for (name, *_), count in branches.items():
        entry = tally.setdefault(name, [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1

    sources = sorted(str(path.relative_to(root)) for path in (root / "rtl").glob("*/*.sv"))
    print(f"coverage of rtl/ from {arguments.runs} runs, bar {BAR:.0f}% of lines and of branches")
    print()
    print(f"| {'Module':<36} | {'Lines':>15} | {'Branches':>15} | Result |")
    print(f"|{'-' * 38}|{'-' * 17}|{'-' * 17}|--------|")
    units = {unit: [0, 0, 0, 0] for unit in UNITS}
    quiet = []
    results = []

    def row(label, entry):
        nonlocal failed
        if entry[1] == 0:
            results.append(f"FAIL coverage {label}: no points")
            failed = True
            return
        line_share = percent(entry[0], entry[1])
        branch_share = percent(entry[2], entry[3])
        good = line_share >= BAR and branch_share >= BAR
        failed |= not good
        result = "PASS" if good else "FAIL"
        results.append(f"{result} coverage {label}: lines {line_share:.1f}%, branches {branch_share:.1f}%")
        print(f"| {label:<36} | {entry[0]:>5}/{entry[1]:<5} {line_share:5.1f}% | "
              f"{entry[2]:>5}/{entry[3]:<5} {branch_share:5.1f}% | {result:<6} |")

    for name in sources:
        unit = name.split("/")[1]
        if unit not in units:
            sys.exit(f"FAIL coverage: {name} is in no unit")
        entry = tally.get(name)
        if name in empty:
            rules_used.add(empty[name])
            if entry is not None:
                print(f"FAIL coverage: {name} has points but is listed as having none")
                failed = True
            continue
        if entry is None:
            quiet.append(name)
            continue
        for index in range(4):
            units[unit][index] += entry[index]
        row(name.split("/")[-1].removesuffix(".sv"), entry)
    for name in tally:
        if name not in sources:
            print(f"FAIL coverage: points in {name}, which is not an RTL source")
            failed = True
    whole = [0, 0, 0, 0]
    for unit in UNITS:
        row(f"unit {unit}", units[unit])
        for index in range(4):
            whole[index] += units[unit][index]
    row("rtl", whole)
    print()
    for name in quiet:
        print(f"FAIL coverage: {name} has no points in any run")
        failed = True

    for number in sorted({number for *_, number in rules} - rules_used):
        print(f"FAIL coverage: exclusion {arguments.exclusions.name}:{number} matches no point")
        failed = True

    # Cover points, each named in a bind module under dv/cov
    declared = set()
    for path in sorted((root / "dv" / "cov").glob("*.sv")):
        declared.update(COVER.findall(path.read_text()))
    found = {}
    for label, count in covers.items():
        module, _, cover = label.rpartition(".")
        found.setdefault(cover, [module.split("__")[0], 0])[1] += count
    known = read_known(root / "dv" / "cov" / "known_covers.txt")
    for cover in known:
        if cover not in declared:
            sys.exit(f"FAIL coverage: known cover point {cover} is declared in no bind module")
    print()
    print(f"| {'Cover point':<44} | {'Bind module':<26} | {'Hits':>10} |")
    print(f"|{'-' * 46}|{'-' * 28}|{'-' * 12}|")
    for cover in sorted(declared | set(found)):
        module, count = found.get(cover, ["(not in any build)", 0])
        print(f"| {cover:<44} | {module:<26} | {count:>10} |")
        if count:
            results.append(f"PASS cover {cover}: {count} hits")
        elif cover in known:
            results.append(f"KNOWN cover {cover}: never hit, {known[cover]}")
        else:
            results.append(f"FAIL cover {cover}: never hit")
            failed = True

    print()
    for number in sorted({number for *_, number in rules}):
        places = [f"{name}:{first}-{last}" if first else f"{name} (no points)"
                  for name, first, last, _, rule in rules if rule == number]
        reason = next(reason for *_, reason, rule in rules if rule == number)
        print(f"EXCLUDED rule {number}, {len(places)} ranges ({', '.join(places[:3])}"
              + (", ..." if len(places) > 3 else "") + f"): {reason}")
    print()
    print("\n".join(results))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
