#!/usr/bin/env python3
"""Run a unit's tests on two revisions and compare their port traces."""

import argparse
import concurrent.futures
import fnmatch
import os
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Testbench, trace writer and seed variable of each unit
UNITS = {
    "l2": {
        "testbench": "dv/l2/tb_rz_l2_bank.sv",
        "writer": "dv/l2/tb_rz_l2_bank_trace.svh",
        "seed": "L2_SEED",
    },
    "xbar": {
        "testbench": "dv/xbar/rz_xbar_tb.sv",
        "writer": "dv/xbar/rz_xbar_tb_trace.svh",
        "seed": "XBAR_SEED",
    },
}


def git(*arguments, cwd=ROOT):
    return subprocess.run(["git", *arguments], cwd=cwd, check=True, capture_output=True,
                          text=True).stdout.strip()


def read_text(path):
    with open(path) as handle:
        return handle.read()


def make_variables(tree, names):
    command = ["make", "-s", "--no-print-directory", "-C", tree, "--eval",
               "print-%: ; @echo '$*=$($*)'"] + ["print-" + name for name in names]
    lines = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    values = dict(line.partition("=")[::2] for line in lines.splitlines() if "=" in line)
    missing = [name for name in names if name not in values]
    if missing:
        raise RuntimeError("%s: make does not print %s" % (tree, " ".join(missing)))
    return values


# Checkout of one revision

def checkout(work, revision):
    if os.path.isdir(revision):
        return "tree " + os.path.abspath(revision), os.path.abspath(revision)
    commit = git("rev-parse", "--verify", revision + "^{commit}")
    tree = os.path.join(work, "trees", commit[:12])
    if not os.path.isdir(tree):
        os.makedirs(os.path.dirname(tree), exist_ok=True)
        git("worktree", "add", "--detach", tree, commit)
    return commit[:12], tree


def install_writer(tree, unit):
    """Give the tree this tree's trace writer, so both sides trace alike."""
    config = UNITS[unit]
    source = os.path.join(ROOT, config["writer"])
    target = os.path.join(tree, config["writer"])
    path = os.path.join(tree, config["testbench"])
    if not os.path.exists(target) or read_text(target) != read_text(source):
        shutil.copyfile(source, target)
        # The tree's own make rules may not know the writer, so the
        # testbench is touched to rebuild
        os.utime(path)
    text = read_text(path)
    include = '`include "%s"' % config["writer"]
    if include not in text:
        end = text.rindex("endmodule")
        text = text[:end] + "  " + include + "\n\n" + text[end:]
        with open(path, "w") as handle:
            handle.write(text)


def build(tree, binaries, jobs, cache):
    binaries = sorted(set(os.path.join(tree, binary) for binary in binaries))
    log = os.path.join(tree, "build", "trace-build.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    with open(log, "w") as handle:
        status = subprocess.run(["make", "-C", tree, "--no-print-directory", "JOBS=%d" % jobs,
                                 "OBJ_CACHE=" + cache] + binaries,
                                stdout=handle, stderr=subprocess.STDOUT).returncode
    return status == 0, log


# Test runs, named the same in both trees

def runs(tree, unit, seeds):
    if unit == "l2":
        names = ["L2_TESTS", "L2_TESTS_DEPTH2", "L2_SEED"]
        values = make_variables(tree, names)
        tests = values["L2_TESTS"].split()
        deep = [test for test in values["L2_TESTS_DEPTH2"].split() if test in tests]
        for seed in seeds:
            for test in tests:
                yield ("depth1/%s.%s" % (test, seed), "build/l2/Vtb_rz_l2_bank", test, seed,
                       "PASS l2/%s\n" % test)
            for test in deep:
                yield ("depth2/%s.%s" % (test, seed), "build/l2/depth2/Vtb_rz_l2_bank", test, seed,
                       "PASS l2/%s\n" % test)
    else:
        values = make_variables(tree, ["XBAR_BUILDS", "XBAR_TESTS"])
        for seed in seeds:
            for configuration in values["XBAR_BUILDS"].split():
                for test in values["XBAR_TESTS"].split():
                    yield ("%s/%s.%s" % (configuration, test, seed),
                           "build/xbar/%s/Vrz_xbar_tb" % configuration, test, seed, "PASS xbar ")


def run_one(tree, label, binary, test, seed, marker):
    trace = os.path.join(tree, "build", "trace", label + ".trace")
    os.makedirs(os.path.dirname(trace), exist_ok=True)
    command = [os.path.join(tree, binary), "+test=" + test, "+verilator+rand+reset+2",
               "+verilator+seed+%s" % seed, "+trace=" + trace]
    log = trace[:-len(".trace")] + ".log"
    with open(log, "w") as handle:
        try:
            status = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=3600).returncode
        except subprocess.TimeoutExpired:
            status = None
    with open(log) as handle:
        passed = status == 0 and any(line.startswith(marker) for line in handle)
    return label, "PASS" if passed else "FAIL", trace


# Trace reading

class Trace:
    def __init__(self, path):
        self.path = path
        self.ports = []
        self.valid = {}
        self.state = {}
        self.end = None

    def groups(self):
        """Yield (cycle, [(port, value), ...]) in cycle order."""
        cycle = None
        events = []
        with open(self.path) as handle:
            for line in handle:
                if line.startswith("# port "):
                    _, _, name, valid = line.split()
                    self.ports.append(name)
                    self.valid[name] = None if valid == "-" else valid
                    continue
                if line.startswith("# end "):
                    self.end = int(line.split()[2])
                    continue
                if line.startswith("#"):
                    continue
                fields = line.split()
                if len(fields) != 3:
                    raise ValueError("%s: unparsed line %r" % (self.path, line))
                now = int(fields[0])
                if now != cycle and events:
                    yield cycle, events
                    events = []
                cycle = now
                events.append((fields[1], fields[2]))
        if events:
            yield cycle, events

    def asserted(self, valid):
        name, _, bit = valid.partition(":")
        value = int(self.state.get(name, "0"), 16)
        return bool((value >> int(bit)) & 1) if bit else value != 0


def differing_bits(first, second):
    try:
        mask = int(first, 16) ^ int(second, 16)
    except (TypeError, ValueError):
        return ""
    if mask == 0:
        return ""
    return " (bits %d:%d differ)" % (mask.bit_length() - 1, (mask & -mask).bit_length() - 1)


def compare(base_path, branch_path):
    """Return (first real difference, first don't-care difference, cycles)."""
    for path in (base_path, branch_path):
        if not os.path.exists(path):
            return ("missing", path), None, None
    base = Trace(base_path)
    branch = Trace(branch_path)
    sides = [base, branch]
    streams = [base.groups(), branch.groups()]
    heads = [next(stream, None) for stream in streams]
    careless = None
    known = -1
    while heads[0] is not None or heads[1] is not None:
        cycle = min(head[0] for head in heads if head is not None)
        touched = set()
        for index in range(2):
            if heads[index] is not None and heads[index][0] == cycle:
                for name, value in heads[index][1]:
                    sides[index].state[name] = value
                    touched.add(name)
                heads[index] = next(streams[index], None)

        # Port order and the payloads of each valid, redone when a port appears
        if len(base.ports) + len(branch.ports) != known:
            known = len(base.ports) + len(branch.ports)
            order = base.ports + [name for name in branch.ports if name not in base.valid]
            rank = {name: index for index, name in enumerate(order)}
            qualifier = {name: base.valid.get(name) or branch.valid.get(name) for name in order}
            payloads = {}
            for name, valid in qualifier.items():
                if valid:
                    payloads.setdefault(valid.partition(":")[0], []).append(name)

        candidates = set(touched)
        for name in touched:
            candidates.update(payloads.get(name, ()))
        differing = []
        for name in sorted(candidates, key=lambda name: rank.get(name, len(rank))):
            first = base.state.get(name)
            second = branch.state.get(name)
            if first == second:
                continue
            valid = qualifier.get(name)
            if valid and not base.asserted(valid) and not branch.asserted(valid):
                if careless is None:
                    careless = (cycle, name, first, second, valid)
                continue
            differing.append((name, first, second))
        if differing:
            name, first, second = differing[0]
            others = [other[0] for other in differing[1:]]
            return (cycle, name, first, second, others), careless, None
    if base.end is None or branch.end is None or base.end != branch.end:
        return ("end", base.end, branch.end), careless, None
    return None, careless, base.end


def describe(difference, careless, cycles):
    if difference is None:
        text = "same ports for %d cycles" % cycles
    elif difference[0] == "missing":
        text = "no trace written to " + difference[1]
    elif difference[0] == "end":
        ends = ["stopped without its end line" if end is None else "ends at cycle %d" % end
                for end in difference[1:]]
        text = "ports agree while both run, but base %s and branch %s" % tuple(ends)
    else:
        cycle, name, first, second, others = difference
        text = "first difference at cycle %d, %s: base %s, branch %s%s" % (
            cycle, name, first, second, differing_bits(first, second))
        if others:
            text += "\n    also differing in that cycle: " + " ".join(others)
    if careless is not None:
        cycle, name, first, second, valid = careless
        text += "\n    don't-care values differ from cycle %d, %s while %s is low" % (
            cycle, name, valid)
    return text


# Both trees, every test

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("base", help="revision, or a directory that holds a tree")
    parser.add_argument("branch", help="revision, or a directory that holds a tree")
    parser.add_argument("--seeds", nargs="+", help="seeds, default the base tree's unit seed")
    parser.add_argument("--only", nargs="+", metavar="GLOB",
                        help="runs to keep, as depth1/smoke.1 or 2x1x1/random.7")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "trace"))
    options = parser.parse_args()

    work = os.path.abspath(options.work)
    cache = os.path.join(work, "objcache")
    results = {}
    commits = {}
    plans = {}
    seeds = options.seeds
    for side, revision in (("base", options.base), ("branch", options.branch)):
        commit, tree = checkout(work, revision)
        commits[side] = commit
        install_writer(tree, options.unit)
        if not seeds:
            variable = UNITS[options.unit]["seed"]
            seeds = [make_variables(tree, [variable])[variable]]
        plans[side] = [plan for plan in runs(tree, options.unit, seeds)
                       if not options.only or any(fnmatch.fnmatch(plan[0], pattern)
                                                  for pattern in options.only)]
        built, log = build(tree, [plan[1] for plan in plans[side]], options.jobs, cache)
        if not built:
            print("FAIL trace %s: %s %s does not build (see %s)" % (
                options.unit, side, commit, log))
            return 1
        with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
            futures = [pool.submit(run_one, tree, *plan) for plan in plans[side]]
            results[side] = {}
            for future in futures:
                label, verdict, trace = future.result()
                results[side][label] = (verdict, trace)

    print("trace %s: base %s (%s), branch %s (%s)" % (
        options.unit, options.base, commits["base"], options.branch, commits["branch"]))
    labels = [plan[0] for plan in plans["base"]]
    labels += [plan[0] for plan in plans["branch"] if plan[0] not in labels]
    same = 0
    for label in labels:
        if label not in results["base"] or label not in results["branch"]:
            side = "base" if label in results["base"] else "branch"
            print("DIFF %s: only in %s" % (label, side))
            continue
        verdicts = (results["base"][label][0], results["branch"][label][0])
        difference, careless, cycles = compare(results["base"][label][1],
                                               results["branch"][label][1])
        if difference is not None:
            status = "DIFF"
        elif verdicts != ("PASS", "PASS"):
            status = "FAIL"
        else:
            status = "SAME"
            same += 1
        print("%s %s: base %s, branch %s, %s" % (status, label, verdicts[0], verdicts[1],
                                                  describe(difference, careless, cycles)))
    print("trace %s: %d of %d runs with the same ports and both passing" % (
        options.unit, same, len(labels)))
    return 0 if same == len(labels) else 1


if __name__ == "__main__":
    sys.exit(main())
