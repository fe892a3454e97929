#!/usr/bin/env python3
"""One line per layout run: syn/pnr_report.py <pnr dir> <run>..."""
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    return metrics


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[1] in ("max", "min"):
            slack[(fields[0], fields[1])] = float(fields[2])
        elif len(fields) == 2 and fields[0] == "unrouted":
            unrouted = int(fields[1])
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    for key in [("WC", "max"), ("WC", "min"), ("BC", "max"), ("BC", "min")]:
        if key not in slack:
            raise ReportError(f"no {key[0]} {key[1]} slack in {path}")
    if unrouted is None:
        raise ReportError(f"no unrouted count in {path}")
    return slack, unrouted


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines() if re.match(r"\s*violation type:", line))


def parse_elapsed(text):
    seconds = 0.0
    for field in text.split(":"):
        seconds = 60 * seconds + float(field)
    return seconds


def read_usage(logs):
    """Wall time summed over the flow's steps and the largest step's peak memory"""
    steps = sorted(logs.glob("[0-9]_*.log"))
    if not steps:
        raise ReportError(f"no step logs in {logs}")
    seconds = 0.0
    peak_kb = 0
    for path in steps:
        match = re.search(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", path.read_text())
        if not match:
            raise ReportError(f"no elapsed time in {path}")
        seconds += parse_elapsed(match.group(1))
        peak_kb = max(peak_kb, int(match.group(2)))
    return seconds, peak_kb


def report(pnr_dir, run):
    logs = pnr_dir / run / "logs" / PLATFORM / run / VARIANT
    reports = pnr_dir / run / "reports" / PLATFORM / run / VARIANT
    final = logs / "6_report.json"
    metrics = read_metrics(final)
    cells = metric(metrics, "finish__design__instance__count__stdcell", final)
    area = metric(metrics, "finish__design__instance__area", final)
    utilization = metric(metrics, "finish__design__instance__utilization", final)
    slack, unrouted = read_signoff(reports / "signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    seconds, peak_kb = read_usage(logs)

    misses = []
    for corner in ("WC", "BC"):
        for path_delay, check in (("max", "setup"), ("min", "hold")):
            if slack[(corner, path_delay)] < 0:
                misses.append(f"{corner} {check}")
    if drc:
        misses.append("DRC")
    if unrouted:
        misses.append("unrouted")
    verdict = "PASS" if not misses else "FAIL " + ",".join(misses)
    line = (
        f"{run}: cells {cells:.0f} area {area:.1f} um2 utilization {100 * utilization:.1f}%"
        f" WC setup {slack[('WC', 'max')]:.1f} hold {slack[('WC', 'min')]:.1f}"
        f" BC setup {slack[('BC', 'max')]:.1f} hold {slack[('BC', 'min')]:.1f} ps"
        f" drc {drc} unrouted {unrouted} time {seconds / 60:.0f} min peak {peak_kb / 1048576:.1f} GB {verdict}"
    )
    return line, not misses


def main():
    if len(sys.argv) < 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    pnr_dir = Path(sys.argv[1])
    passed = True
    for run in sys.argv[2:]:
        try:
            line, ok = report(pnr_dir, run)
        except (ReportError, ValueError) as error:
            line, ok = f"{run}: FAIL {error}", False
        print(line)
        passed = passed and ok
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
