#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the simulation suite in parallel
# =============================================================================
import argparse
import fcntl
import functools
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

import jobs

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TOP_FILES = ["rtl/recon.f", "dv/checkers/checkers.f", "dv/tb/tb.f"]
SORTER_FILES = ["rtl/sorter.f", "dv/checkers/sorter_checkers.f", "dv/sorter/tb_sorter.f"]
MOTION_FILES = ["rtl/motion.f", "dv/checkers/motion_checkers.f", "dv/motion/tb_motion.f"]
CASE_KINDS = {"case": "ao_model.gen_case", "sorter": "ao_model.sorter.gen_case",
              "motion": "ao_model.motion.gen_case", "motion_unit": "ao_model.motion.gen_unit"}
SENS_FILES = "rtl/sens.f"
MACRO_FILES = ["dv/macros/ao_regfile_model.v", "dv/macros/fakeregfile_128x64.v",
               "dv/macros/fakeregfile_64x64.v", "dv/macros/fakeregfile_32x46.v"]
PERF_MONITOR = "dv/perf/ao_perf_monitor.sv"
CASES = "build/cases"
TIMEOUT_S = 1800
OUTPUT_LIMIT = 256 << 20


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def parse_suite(path):
    tests = []
    for fields in read_table(path):
        test = {"name": fields[0], "kind": fields[1]}
        for item in fields[2:]:
            key, _, value = item.partition("=")
            test[key] = value
        tests.append(test)
    return tests


def case_dir(cases, name):
    return os.path.join(cases, name)


def run_model(*args):
    env = dict(os.environ, PYTHONPATH=os.path.join(ROOT, "dv", "model"))
    return subprocess.run(
        [sys.executable, "-m"] + list(args),
        cwd=ROOT, env=env, capture_output=True, text=True, timeout=TIMEOUT_S)


def case_kind(test):
    """Key in CASE_KINDS of the writer of the test's case, or None. A unit
    bench names its writer with gen=."""
    if test["kind"] in CASE_KINDS:
        return test["kind"]
    return test.get("gen")


def case_plusarg(test, cases):
    """A unit bench reads the files of its case folder, the others a script."""
    folder = case_dir(cases, test["case"])
    if test["kind"] == "unit":
        return "+case=" + folder
    return "+case=" + os.path.join(folder, "script.txt")


def generate_case(name, cases, source, seed, kind="case"):
    out = case_dir(cases, name)
    source = os.path.join(ROOT, "dv", "tests", "cases", source + ".json")
    extra = [] if seed is None else ["--seed", str(seed)]
    result = run_model(CASE_KINDS[kind], source, out, *extra)
    if result.returncode != 0:
        raise RuntimeError("case generation failed for %s:\n%s%s"
                           % (name, result.stdout, result.stderr))
    return out


@functools.lru_cache(maxsize=None)
def model_digest():
    """Digest of the model's sources and pinned packages."""
    digest = hashlib.sha256()
    model = os.path.join(ROOT, "dv", "model")
    paths = [os.path.join(model, "requirements.txt")]
    for folder, names, files in os.walk(os.path.join(model, "ao_model")):
        names[:] = sorted(n for n in names if n != "__pycache__")
        paths += [os.path.join(folder, f) for f in sorted(files)
                  if f.endswith(".py")]
    for path in paths:
        digest.update(os.path.relpath(path, model).encode() + b"\0")
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def ensure_case(name, cases, source, seed, kind="case"):
    """Writes a case unless the same source, seed and model wrote it already,
    and returns True when it was written. The lock lets the suite, coverage
    and mutant runs share one folder of cases while they run together."""
    os.makedirs(cases, exist_ok=True)
    out = case_dir(cases, name)
    path = os.path.join(ROOT, "dv", "tests", "cases", source + ".json")
    with open(path, "rb") as handle:
        digest = hashlib.sha256(handle.read())
    digest.update(("\0%s\0%s\0%s" % (kind, seed, model_digest())).encode())
    stamp = digest.hexdigest()
    stamp_path = os.path.join(out, "stamp")
    with open(out + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            with open(stamp_path) as handle:
                if handle.read().strip() == stamp:
                    return False
        except OSError:
            pass
        shutil.rmtree(out, ignore_errors=True)
        generate_case(name, cases, source, seed, kind)
        with open(stamp_path, "w") as handle:
            handle.write(stamp + "\n")
    return True


def seeded(test, seed):
    """A copy of a test on another seed, with its case written on that seed."""
    name = "%s.seed%d" % (test["name"], seed)
    copy = dict(test, name=name, seed=str(seed))
    if case_kind(test):
        copy.update(case="%s.seed%d" % (test["case"], seed),
                    source=test["case"], case_seed=seed)
    return copy


def ratio_log(test, build):
    return os.path.join(build, "logs", test["name"] + "_ratio.txt")


def ratio_check(test, build, cases):
    # The sens build has no ratio unit, so its cases carry no expected file
    expected = os.path.join(case_dir(cases, test["case"]), "ratio_expected.txt")
    if not os.path.exists(expected):
        return True, ""
    result = run_model("ao_model.ratio_check", expected, ratio_log(test, build))
    return result.returncode == 0, result.stdout + result.stderr


def perf_check(test, build, cases):
    """Throughput figures of a throughput case against the target."""
    source = os.path.join(ROOT, "dv", "tests", "cases",
                          test.get("source", test["case"]) + ".json")
    with open(source) as handle:
        events = json.load(handle)["events"]
    result = subprocess.run(
        [sys.executable, os.path.join(ROOT, "dv", "perf", "check_perf.py"),
         os.path.join(build, "logs", test["name"] + ".log"),
         os.path.join(case_dir(cases, test["case"]), "summary.json"),
         "--min-events", str(events)],
        cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT_S)
    return result.returncode == 0, result.stdout + result.stderr


def top_files(defines, perf=False):
    """Design, checkers and testbench, with the macro models and the
    throughput monitor when used."""
    files = ["rtl/sens.f" if "AO_SENS" in defines else TOP_FILES[0]]
    files += TOP_FILES[1:]
    if "AO_USE_MACROS" in defines:
        files += MACRO_FILES
    if perf:
        files.append(PERF_MONITOR)
    return files


def motion_files():
    """The motion corrector's file lists, its unit checkers where they exist."""
    return [f for f in MOTION_FILES
            if "checkers" not in f or os.path.exists(os.path.join(ROOT, f))]


def command(test, build, cases):
    template = os.environ.get("SIM_TEMPLATE")
    if not template:
        raise RuntimeError("SIM_TEMPLATE is not set")
    defines = [d for d in test.get("defines", "").split(",") if d]
    plusargs = [p for p in test.get("plusargs", "").split(",") if p]
    sens = "AO_SENS" in defines
    dut = "ao_sens" if sens else "ao_recon"
    if test["kind"] == "sorter":
        files = SORTER_FILES
        top = "tb_sorter"
        dut = "ao_sorter"
        plusargs.append(case_plusarg(test, cases))
        plusargs.append("+seed=" + test.get("seed", "1"))
    elif test["kind"] == "motion":
        files = motion_files()
        top = "tb_motion"
        dut = "ao_motion"
        plusargs.append(case_plusarg(test, cases))
        plusargs.append("+seed=" + test.get("seed", "1"))
    elif test["kind"] == "case":
        files = top_files(defines, test.get("perf") == "yes")
        top = "tb_top"
        plusargs.append(case_plusarg(test, cases))
        plusargs.append("+ratio_log=" + ratio_log(test, build))
    else:
        files = test["files"].split(",")
        top = test["top"]
        dut = test.get("dut", dut)
        if case_kind(test):
            plusargs.append(case_plusarg(test, cases))
    if test.get("init") == "random":
        init = os.environ.get("SIM_RANDOM_INIT")
        if not init:
            raise RuntimeError("SIM_RANDOM_INIT is not set")
        plusargs.insert(0, init.format(seed=test.get("seed", "1"), dut=dut))
    return template.format(
        defines=" ".join("+define+" + d for d in defines),
        files=" ".join(("-f " + f) if f.endswith(".f") else f for f in files),
        top=top,
        seed=test.get("seed", "1"),
        plusargs=" ".join(p if p.startswith("--") else shlex.quote(p)
                          for p in plusargs))


def simulate(cmd, log_path):
    """Return code and output of one simulation, written to its log as it runs.

    A run whose log passes OUTPUT_LIMIT or whose time passes TIMEOUT_S is
    stopped and fails, so that a run printing without end can fill neither
    the memory nor the disk.
    """
    with open(log_path, "w") as handle:
        proc = subprocess.Popen(cmd, shell=True, cwd=ROOT, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        start = time.time()
        while True:
            try:
                code = proc.wait(timeout=0.5)
                break
            except subprocess.TimeoutExpired:
                pass
            over = os.path.getsize(log_path) > OUTPUT_LIMIT
            if over or time.time() - start > TIMEOUT_S:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                with open(log_path, "rb") as log:
                    head = log.read(1 << 20).decode(errors="replace")
                reason = ("output past %d MB" % (OUTPUT_LIMIT >> 20) if over
                          else "time-out after %d s" % TIMEOUT_S)
                return 1, head + "\nstopped: %s\n" % reason
    with open(log_path, errors="replace") as log:
        return code, log.read()


def run(test, build, cases):
    log_path = os.path.join(build, "logs", test["name"] + ".log")
    try:
        cmd = command(test, build, cases)
        code, text = simulate(cmd, log_path)
        summary = re.findall(r"(\d+) passed, (\d+) failed", text)
        passed = (code == 0 and "TEST FAILED" not in text
                  and ("TEST PASSED" in text
                       or (summary and all(int(f) == 0 and int(p) > 0
                                           for p, f in summary))))
        if passed and test["kind"] == "case":
            passed, report = ratio_check(test, build, cases)
            text += report
        # The check reads the log, so the run's output is written first
        if passed and test.get("perf") == "yes":
            with open(log_path, "w") as handle:
                handle.write(text)
            passed, report = perf_check(test, build, cases)
            text += report
    except subprocess.TimeoutExpired:
        text, passed = "time-out after %d s\n" % TIMEOUT_S, False
    except RuntimeError as error:
        text, passed = str(error) + "\n", False
    with open(log_path, "w") as handle:
        handle.write(text)
    return passed, text


def case_jobs(tests, cases, times):
    """One job a case, shared by every test that replays it."""
    made = {}
    for test in tests:
        name = test.get("case")
        if not case_kind(test) or name in made:
            continue
        args = (name, cases, test.get("source", name), test.get("case_seed"),
                case_kind(test))
        made[name] = jobs.Job("case " + name, lambda args=args: ensure_case(*args),
                              estimate=times.get("case " + name, 0.0))
    return made


def case_report(job):
    """Prints a case job's line, and returns False when it failed."""
    name = job.name.split(" ", 1)[1]
    if job.ok:
        print("CASE %-40s %6.1f s%s" % (name, job.seconds,
                                       "" if job.result else " (already written)"),
              flush=True)
        return True
    tail = "\n".join(job.error.strip().splitlines()[-20:])
    print("FAIL generate %s %6.1f s\n%s" % (name, job.seconds, tail), flush=True)
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="dv/tests/suite.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--cases", default=CASES,
                        help="folder of generated cases, shared by the runners")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="comma list of test names")
    parser.add_argument("--seed", default="",
                        help="comma list of seeds; every selected test runs "
                        "once on each, its case written on that seed")
    args = parser.parse_args()

    start = time.time()
    build = os.path.join(ROOT, args.build)
    cases = os.path.join(ROOT, args.cases)
    os.makedirs(os.path.join(build, "logs"), exist_ok=True)
    tests = parse_suite(os.path.join(ROOT, args.suite))
    if args.only:
        wanted = set(args.only.split(","))
        tests = [t for t in tests if t["name"] in wanted]
    if args.seed:
        tests = [seeded(t, int(s)) for s in args.seed.split(",") for t in tests]
    known = {row[0] for row in read_table(os.path.join(ROOT, args.known))}

    # -------------------------------------------------------------------------
    # Jobs: every case, then the tests that replay it
    # -------------------------------------------------------------------------
    # Run times of the last run order the jobs, longest chain first. Without
    # them the suite's own order holds.
    times_path = os.path.join(build, "times.json")
    times = jobs.load_times(times_path)
    writers = case_jobs(tests, cases, times)
    order = []
    for test in tests:
        writer = writers.get(test.get("case")) if case_kind(test) else None
        if writer is not None and writer not in order:
            order.append(writer)

        # A test whose case could not be written is not run
        def action(test=test, writer=writer):
            if writer is not None and not writer.ok:
                return None
            return run(test, build, cases)

        order.append(jobs.Job(test["name"], action, after=[writer] if writer else [],
                              estimate=times.get(test["name"], 0.0)))

    counts = {"passed": 0, "unexpected": 0, "known": 0}
    case_names = {job.name for job in writers.values()}

    def report(job):
        if job.name in case_names:
            counts["unexpected"] += not case_report(job)
            return
        if job.ok and job.result is None:
            return
        ok, text = job.result if job.ok else (False, job.error)
        if ok:
            counts["passed"] += 1
            print("PASS %-40s %6.1f s" % (job.name, job.seconds), flush=True)
        elif job.name in known:
            counts["known"] += 1
            print("KNOWN %-39s %6.1f s (listed known issue)"
                  % (job.name, job.seconds), flush=True)
        else:
            counts["unexpected"] += 1
            tail = "\n".join(text.strip().splitlines()[-15:])
            print("FAIL %-40s %6.1f s\n%s" % (job.name, job.seconds, tail),
                  flush=True)

    slots = jobs.Slots(args.jobs)
    jobs.run(order, slots, report)
    jobs.save_times(times_path, order, times)

    if counts["known"]:
        print("%d listed known issues failed as expected" % counts["known"])
    print("%d passed, %d failed" % (counts["passed"], counts["unexpected"]))
    label = "sim-test" if args.build == "build/sim" else os.path.basename(build)
    print(jobs.total_line(label, order, slots, start))
    return 1 if counts["unexpected"] or not counts["passed"] else 0


if __name__ == "__main__":
    sys.exit(main())
