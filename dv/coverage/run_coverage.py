#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : suite on Verilator coverage builds, merged RTL coverage
# =============================================================================
import argparse
import collections
import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import jobs  # noqa: E402
import run_tests  # noqa: E402

COVER_FILES = {
    "tb_top": ["dv/coverage/ao_cover.sv", "dv/coverage/ao_rmw_cover.sv"],
    "tb_rmw": ["dv/coverage/ao_rmw_cover.sv"],
    "tb_sorter": ["dv/coverage/ao_sorter_cover.sv"],
    "tb_motion": ["dv/coverage/ao_motion_cover.sv"],
}
# The model is verilated here and compiled by its own make below, so that the
# runtime objects, which are the same in every build, are compiled once.
VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
             "--coverage-line", "--coverage-user", "-Wno-fatal",
             "--x-initial", "unique"]
# Generated C++ is compiled without optimization, because most builds serve a
# few short runs. A build that serves OPTIMIZE_RUNS runs or more is compiled
# at -O1, because its runs at -O0 would take longer than the extra compile
# (kernel testbench: compile 155 s against 323 s of CPU time, smoke_4lane
# 26 s against 6 s).
OPT_PLAIN = "OPT_FAST=-O0"
OPT_RUNS = "OPT_FAST=-O1"
OPTIMIZE_RUNS = 8
RUN_ARGS = ["+verilator+error+limit+100"]
BUILD_TIMEOUT_S = 3600
RUN_TIMEOUT_S = 1800
# Compile jobs of one build when the runner has no job server. Under one,
# the build's own make takes tokens from it.
BUILD_JOBS = 2
LIMIT_PCT = 90.0


# =============================================================================
# Builds and runs
# =============================================================================
def build_key(test):
    defines = tuple(sorted(d for d in test.get("defines", "").split(",") if d))
    if test["kind"] == "case":
        return ("tb_top", tuple(run_tests.top_files(defines)), defines)
    if test["kind"] == "sorter":
        return ("tb_sorter", tuple(run_tests.SORTER_FILES), defines)
    if test["kind"] == "motion":
        return ("tb_motion", tuple(run_tests.motion_files()), defines)
    return (test["top"], tuple(test["files"].split(",")), defines)


def build_name(key):
    top, _, defines = key
    words = [top] + [d.lower().replace("=", "") for d in defines]
    return re.sub(r"[^a-z0-9_]+", "_", "_".join(words).lower())


def step(cmd, slots):
    """Runs one build command and returns its success and its log text."""
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                timeout=BUILD_TIMEOUT_S,
                                pass_fds=slots.server_fds())
        text = result.stdout + result.stderr
        return result.returncode == 0, " ".join(cmd) + "\n" + text
    except subprocess.TimeoutExpired:
        return False, " ".join(cmd) + "\ntime-out after %d s\n" % BUILD_TIMEOUT_S


def runtime_objects(folder, top):
    """The Verilator runtime objects that a build links."""
    with open(os.path.join(folder, "V%s_classes.mk" % top)) as handle:
        text = handle.read().replace("\\\n", " ")
    names = []
    for line in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+=(.*)$", text, re.M):
        names += [name + ".o" for name in line.split()]
    return names


def share_runtime(folder, top, compile_cmd, out, slots):
    """Copies the runtime objects in from an earlier build whose compile
    commands for them are the same, or compiles them and keeps a copy."""
    objects = runtime_objects(folder, top)
    alone = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS")}
    plan = subprocess.run(compile_cmd + ["-s", "-n", "--no-print-directory"] + objects,
                          cwd=ROOT, env=alone, capture_output=True, text=True)
    if plan.returncode != 0:
        return False, "runtime objects of %s not planned\n%s" % (folder, plan.stderr)
    if not plan.stdout.strip():
        return True, ""
    store = os.path.join(out, "runtime",
                         hashlib.sha256(plan.stdout.encode()).hexdigest()[:16])
    os.makedirs(os.path.dirname(store), exist_ok=True)
    with open(store + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.isdir(store):
            for name in os.listdir(store):
                shutil.copyfile(os.path.join(store, name), os.path.join(folder, name))
            return True, "runtime objects copied from %s\n" % store
        ok, text = step(compile_cmd + objects, slots)
        if ok:
            kept = store + ".new"
            shutil.rmtree(kept, ignore_errors=True)
            os.makedirs(kept)
            for name in objects:
                for path in (name, name[:-2] + ".d"):
                    if os.path.isfile(os.path.join(folder, path)):
                        shutil.copyfile(os.path.join(folder, path),
                                        os.path.join(kept, path))
            os.rename(kept, store)
        return ok, text


def build(key, out, runs, slots):
    top, files, defines = key
    folder = os.path.join(out, "obj_" + build_name(key))
    verilate = VERILATOR + ["--top-module", top, "-Mdir", folder]
    verilate += ["+define+" + d for d in defines]
    for path in files:
        verilate += ["-f", path] if path.endswith(".f") else [path]
    verilate += COVER_FILES.get(top, [])
    # Under a job server the build's make takes its tokens, so it gets no -j
    compile_cmd = ["make", "-C", folder, "-f", "V%s.mk" % top,
                   OPT_RUNS if runs >= OPTIMIZE_RUNS else OPT_PLAIN]
    if not slots.shared:
        compile_cmd += ["-j", str(BUILD_JOBS)]
    log_path = folder + ".log"
    for attempt in range(2):
        log = []
        for action in (lambda: step(verilate, slots),
                       lambda: share_runtime(folder, top, compile_cmd, out, slots),
                       lambda: step(compile_cmd, slots)):
            start = time.time()
            ok, text = action()
            log.append(text + "(%.1f s)\n" % (time.time() - start))
            if not ok:
                break
        if ok or "time-out after" in text:
            break
        # An interrupted build can leave a stale precompiled header behind,
        # so a failed build is retried once from an empty folder.
        shutil.rmtree(folder, ignore_errors=True)
    with open(log_path, "w") as handle:
        handle.write("".join(log))
    binary = os.path.join(folder, "V" + top)
    ok = ok and os.path.isfile(binary)
    return ok, binary, log_path


def run_passed(text, returncode):
    # An assertion under the error limit can leave the exit status at zero.
    if returncode != 0 or "TEST FAILED" in text:
        return False
    if any(line.startswith("%Error") for line in text.splitlines()):
        return False
    if "TEST PASSED" in text:
        return True
    summary = re.findall(r"(\d+) passed, (\d+) failed", text)
    return bool(summary) and all(int(f) == 0 and int(p) > 0
                                 for p, f in summary)


def run(test, binary, out, cases):
    name = test["name"]
    data = os.path.join(out, "runs", name + ".dat")
    log_path = os.path.join(out, "runs", name + ".log")
    if os.path.exists(data):
        os.remove(data)
    seed = test.get("seed", "1")
    cmd = [binary] + [p for p in test.get("plusargs", "").split(",") if p]
    if run_tests.case_kind(test):
        cmd.append(run_tests.case_plusarg(test, cases))
        if test["kind"] == "case":
            cmd.append("+ratio_log=" + run_tests.ratio_log(test, out))
        cmd.append("+seed=" + seed)
    if test.get("init") == "random":
        cmd.append("+verilator+rand+reset+2")
    cmd += ["+verilator+seed+" + seed, "+verilator+coverage+file+" + data]
    cmd += RUN_ARGS
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                                timeout=RUN_TIMEOUT_S)
        text = result.stdout + result.stderr
        ok = run_passed(text, result.returncode)
        if ok and test["kind"] == "case":
            ok, report = run_tests.ratio_check(test, out, cases)
            text += report
    except subprocess.TimeoutExpired:
        text, ok = "time-out after %d s\n" % RUN_TIMEOUT_S, False
    if ok and not (os.path.isfile(data) and os.path.getsize(data) > 0):
        text += "no coverage file written\n"
        ok = False
    # A failed run counts nothing, so its coverage file is removed.
    if not ok and os.path.exists(data):
        os.remove(data)
    with open(log_path, "w") as handle:
        handle.write(" ".join(cmd) + "\n" + text)
    return ok, text


# =============================================================================
# Coverage database
# =============================================================================
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", line)
            if not match:
                raise ValueError("%s:%d: line not understood" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


ANCHOR = re.compile(r'^(\S+)\s+"((?:[^"\\]|\\.)+)"(-\d+)?(\+\d+)?\s+(\S.*)$')


def anchor_lines(source, anchor):
    """Lines of source (1-based) whose text contains anchor."""
    with open(os.path.join(ROOT, source)) as handle:
        return [number for number, text in enumerate(handle, 1)
                if anchor in text]


def read_exclusions(path):
    """Rules keyed to source text, so that edits elsewhere cannot move them.

    A code rule names a file, a quoted text found on exactly one line of it,
    and optionally -M and +N to widen the rule to M lines above and N lines
    below that line. A cover rule names one bin.
    """
    lines, bins = [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("cover "):
                words = text.split(None, 2)
                if len(words) < 3:
                    raise ValueError("%s:%d: an exclusion needs its reason"
                                     % (path, number))
                bins.append({"bin": words[1], "reason": words[2],
                             "where": number, "used": 0})
                continue
            match = ANCHOR.match(text)
            if match is None:
                raise ValueError("%s:%d: expected file, quoted source text, "
                                 "optional -M+N and a reason" % (path, number))
            source, anchor, above, below, reason = match.groups()
            anchor = anchor.replace('\\"', '"')
            try:
                found = anchor_lines(source, anchor)
            except OSError:
                raise ValueError("%s:%d: no file %s" % (path, number, source))
            if len(found) != 1:
                raise ValueError("%s:%d: text found on %d lines of %s, "
                                 "not exactly one" % (path, number,
                                                      len(found), source))
            first = found[0] - (int(above[1:]) if above else 0)
            last = found[0] + (int(below[1:]) if below else 0)
            lines.append({"file": source, "first": first, "last": last,
                          "reason": reason, "where": number, "used": 0})
    return lines, bins


def span(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def summarize(points, excl_lines, excl_bins):
    code = collections.defaultdict(int)
    cover = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t", "")
        source = fields.get("f", "")
        if kind == "line" and source.startswith("rtl/") \
                and source.endswith(".v"):
            # A block point holds every source line it spans.
            for line in span(fields.get("S", fields["l"])):
                code[(source, line, "", kind, "")] += count
        elif kind == "branch" and source.startswith("rtl/") \
                and source.endswith(".v"):
            key = (source, int(fields["l"]), fields.get("n", ""), kind,
                   fields.get("o", ""))
            code[key] += count
        elif kind == "covergroup" and fields.get("bin_type") in (
                "illegal", "ignore"):
            continue
        elif kind == "covergroup":
            page = fields.get("page", "").split("/", 1)[-1]
            cover[page + "." + fields.get("h", "").split(".", 1)[-1]] += count

    kept = {}
    excluded = 0
    for key, count in code.items():
        rule = next((r for r in excl_lines if r["file"] == key[0]
                     and r["first"] <= key[1] <= r["last"]), None)
        if rule is None:
            kept[key] = count
        else:
            rule["used"] += 1
            excluded += 1

    bins = {}
    for name, count in cover.items():
        rule = next((r for r in excl_bins if r["bin"] == name), None)
        if rule is None:
            bins[name] = count
        else:
            rule["used"] += 1
    return kept, excluded, bins


def holes(kept):
    missed = collections.defaultdict(set)
    for (source, line, _, _, _), count in kept.items():
        if count == 0:
            missed[source].add(line)
    ranges = []
    for source, lines in missed.items():
        lines = sorted(lines)
        first = prev = lines[0]
        size = 1
        for line in lines[1:]:
            if line - prev > 3:
                ranges.append((size, source, first, prev))
                first, size = line, 0
            prev = line
            size += 1
        ranges.append((size, source, first, prev))
    return sorted(ranges, key=lambda r: (-r[0], r[1], r[2]))


def has_statements(source):
    """False for a file of instances and continuous assignments only, which
    holds no line or branch point. Such a file must still be listed in a
    build file list."""
    with open(os.path.join(ROOT, source)) as handle:
        text = re.sub(r"//.*", "", handle.read())
    if re.search(r"\b(always|initial|function|task)\b", text):
        return True
    name = os.path.basename(source)
    for listing in ("rtl/recon.f", "rtl/sens.f", "rtl/sorter.f", "rtl/motion.f"):
        if not os.path.exists(os.path.join(ROOT, listing)):
            continue
        with open(os.path.join(ROOT, listing)) as handle:
            if any(os.path.basename(line.strip()) == name for line in handle):
                return False
    return True


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# =============================================================================
# Main
# =============================================================================
def coverage(summary):
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="dv/tests/suite.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--exclude", default="dv/coverage/exclusions.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--cases", default=run_tests.CASES,
                        help="folder of generated cases, shared by the runners")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="comma list of test names")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the runs already on disk")
    parser.add_argument("--check-exclusions", action="store_true",
                        help="resolve the exclusions and print their lines")
    args = parser.parse_args()

    if args.check_exclusions:
        try:
            excl_lines, excl_bins = read_exclusions(
                os.path.join(ROOT, args.exclude))
        except ValueError as error:
            print("FAIL %s" % error)
            return 1
        for rule in excl_lines:
            print("%-26s %5d-%-5d %s" % (rule["file"], rule["first"],
                                         rule["last"], rule["reason"]))
        for rule in excl_bins:
            print("cover %s %s" % (rule["bin"], rule["reason"]))
        return 0

    out = os.path.join(ROOT, args.build)
    cases = os.path.join(ROOT, args.cases)
    os.makedirs(os.path.join(out, "runs"), exist_ok=True)
    os.makedirs(os.path.join(out, "logs"), exist_ok=True)
    tests = run_tests.parse_suite(os.path.join(ROOT, args.suite))
    # The throughput cases run the same testbench on long streams, one of
    # them at the full size, which would need a build of its own.
    tests = [t for t in tests if t.get("perf") != "yes"]
    if args.only:
        wanted = set(args.only.split(","))
        tests = [t for t in tests if t["name"] in wanted]
    known = {row[0] for row in run_tests.read_table(
        os.path.join(ROOT, args.known))}
    known_failed = set()
    failures = []

    # -------------------------------------------------------------------------
    # Cases, builds and runs
    # -------------------------------------------------------------------------
    # The runs of a build start as soon as it and their cases are done, so
    # that the long builds overlap the short runs. Without the run times of an
    # earlier run, the builds with the most runs start first.
    if not args.report_only:
        times_path = os.path.join(out, "times.json")
        times = jobs.load_times(times_path)
        slots = jobs.Slots(args.jobs)
        writers = run_tests.case_jobs(tests, cases, times)
        keys = sorted({build_key(t) for t in tests})
        keys.sort(key=lambda k: (k[0] not in ("tb_top", "tb_sorter", "tb_motion"),
                                 -sum(build_key(t) == k for t in tests)))
        builders = {}
        for key in keys:
            runs = sum(build_key(t) == key for t in tests)
            name = "build " + build_name(key)
            builders[key] = jobs.Job(
                name, lambda key=key, runs=runs: build(key, out, runs, slots),
                estimate=times.get(name, 0.0), weight=BUILD_JOBS)
        runners = []
        for test in tests:
            builder = builders[build_key(test)]
            writer = writers.get(test.get("case")) \
                if run_tests.case_kind(test) else None

            # A run whose build or case failed is not started
            def action(test=test, builder=builder, writer=writer):
                if not (builder.ok and builder.result[0]):
                    return None
                if writer is not None and not writer.ok:
                    return None
                return run(test, builder.result[1], out, cases)

            runners.append(jobs.Job(test["name"], action,
                                    after=[builder] + ([writer] if writer else []),
                                    estimate=times.get(test["name"], 0.0)))
        order = list(builders.values()) + list(writers.values()) + runners
        case_names = {job.name for job in writers.values()}

        def report(job):
            if job.name in case_names:
                if not run_tests.case_report(job):
                    failures.append(job.name.replace("case ", "generate ", 1))
                return
            if job.name.startswith("build "):
                if job.ok and job.result[0]:
                    print("BUILT %-40s %6.1f s" % (job.name[6:], job.seconds),
                          flush=True)
                    return
                failures.append(job.name)
                print("FAIL build %-35s %6.1f s, see %s"
                      % (job.name[6:], job.seconds,
                         job.result[2] if job.ok else "\n" + job.error),
                      flush=True)
                return
            if job.ok and job.result is None:
                failures.append(job.name)
                return
            ok, text = job.result if job.ok else (False, job.error)
            if ok:
                print("PASS %-40s %6.1f s" % (job.name, job.seconds), flush=True)
            elif job.name in known:
                known_failed.add(job.name)
                print("KNOWN %-39s %6.1f s (listed known issue, not merged)"
                      % (job.name, job.seconds), flush=True)
            else:
                failures.append(job.name)
                tail = "\n".join(text.strip().splitlines()[-10:])
                print("FAIL %-40s %6.1f s\n%s" % (job.name, job.seconds, tail),
                      flush=True)

        summary["jobs"], summary["slots"] = order, slots
        jobs.run(order, slots, report)
        jobs.save_times(times_path, order, times)

    # -------------------------------------------------------------------------
    # Merge
    # -------------------------------------------------------------------------
    data = [os.path.join(out, "runs", t["name"] + ".dat") for t in tests]
    data = [d for d in data if os.path.isfile(d)]
    for test in tests:
        path = os.path.join(out, "runs", test["name"] + ".dat")
        if not os.path.isfile(path) and test["name"] not in failures \
                and test["name"] not in known_failed:
            failures.append(test["name"])
            print("FAIL %s: no coverage file" % test["name"])
    merged = os.path.join(out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not data:
        print("FAIL no coverage data")
        return 1
    result = subprocess.run(["verilator_coverage", "--write", merged] + data,
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        print("FAIL merge\n" + result.stdout + result.stderr)
        return 1
    annotate = os.path.join(out, "annotated")
    shutil.rmtree(annotate, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", annotate,
                    "--annotate-min", "1", merged], cwd=ROOT,
                   capture_output=True, text=True)

    # -------------------------------------------------------------------------
    # Line and branch figures of the RTL
    # -------------------------------------------------------------------------
    try:
        excl_lines, excl_bins = read_exclusions(os.path.join(ROOT, args.exclude))
        kept, excluded, bins = summarize(read_points(merged), excl_lines,
                                         excl_bins)
    except (OSError, ValueError) as error:
        print("FAIL %s" % error)
        return 1

    figures = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _, _, kind, _), count in kept.items():
        row = figures[source]
        slot = 0 if kind == "line" else 2
        row[slot] += count > 0
        row[slot + 1] += 1
    rtl_files = sorted(os.path.join("rtl", f) for f in os.listdir(
        os.path.join(ROOT, "rtl")) if f.endswith(".v"))
    lines = ["%-26s %8s %7s %8s %7s" % ("file", "lines", "%", "branches", "%")]
    total = [0, 0, 0, 0]
    for source in rtl_files:
        row = figures.get(source)
        if row is None and not has_statements(source):
            lines.append("%-26s %8s" % (source, "no statements"))
            continue
        # A file whose every point a rule excludes, such as the CRC leaf with
        # its constant function, has data but no figure
        if row is None and any(r["file"] == source and r["used"] for r in excl_lines):
            lines.append("%-26s %8s" % (source, "all excluded"))
            continue
        if row is None:
            lines.append("%-26s %8s" % (source, "no data"))
            failures.append("no coverage data for " + source)
            continue
        total = [a + b for a, b in zip(total, row)]
        lines.append("%-26s %4d/%-4d %6.1f %4d/%-4d %6.1f" % (
            source, row[0], row[1], percent(row[0], row[1]),
            row[2], row[3], percent(row[2], row[3])))
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    lines.append("%-26s %4d/%-4d %6.1f %4d/%-4d %6.1f" % (
        "total", total[0], total[1], line_pct, total[2], total[3], branch_pct))
    lines.append("%d points excluded by %d rules" % (excluded, len(excl_lines)))

    # -------------------------------------------------------------------------
    # Cover points
    # -------------------------------------------------------------------------
    hit = sum(1 for c in bins.values() if c > 0)
    lines.append("")
    lines.append("cover bins hit: %d of %d (%d excluded)"
                 % (hit, len(bins), sum(r["used"] for r in excl_bins)))
    for name in sorted(bins):
        if bins[name] == 0:
            lines.append("  missed %s" % name)

    for rule in excl_lines + excl_bins:
        if not rule["used"]:
            failures.append("exclusion on line %d matches nothing"
                            % rule["where"])

    report = "\n".join(lines) + "\n"
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write(report)
    with open(os.path.join(out, "holes.txt"), "w") as handle:
        for size, source, first, last in holes(kept):
            handle.write("%-26s %5d-%-5d %3d lines with a missed point\n"
                         % (source, first, last, size))
    print(report, end="")

    if line_pct < LIMIT_PCT:
        failures.append("line coverage %.1f%% below %.0f%%" % (line_pct, LIMIT_PCT))
    if branch_pct < LIMIT_PCT:
        failures.append("branch coverage %.1f%% below %.0f%%"
                        % (branch_pct, LIMIT_PCT))
    missed = len(bins) - hit
    if missed or not bins:
        failures.append("%d cover bins missed" % missed if bins
                        else "no cover bins in the database")
    for failure in failures:
        print("FAIL %s" % failure)
    print("coverage %s" % ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


def main():
    start = time.time()
    summary = {}
    status = coverage(summary)
    if summary:
        print(jobs.total_line("coverage", summary["jobs"], summary["slots"],
                              start))
    return status


if __name__ == "__main__":
    sys.exit(main())
