#!/usr/bin/env python3
# =============================================================================
# mutants.py : draws, applies and runs the RTL mutants
# =============================================================================
import argparse
import fnmatch
import glob
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import jobs  # noqa: E402
import run_tests  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "result"]
EXCLUDED = {"ao_recon.v", "ao_sens.v", "ao_sorter.v", "ao_motion.v", "ao_recip_seed_rom.v",
            "ao_length_rom.v", "ao_motion_rcp_rom.v", "ao_motion_rsq_rom.v", "ao_ram_1r1w.v",
            "ao_reset_sync.v"}
UNIT_MIN = 3
UNIT_MIN_OF = {"ao_arbiter": 5, "ao_rmw": 5, "ao_lane_fsum": 5}
GROUP_MIN = {"ao_setup": 8}
# Companion blocks, with the least number of rows of all their units
BLOCK_MIN = {"ao_sorter": 30, "ao_motion": 30}
FOCUS_PER_UNIT = 2
RUN_TIMEOUT_S = 900
WATCHDOG_FACTOR = 3
# Guessed length of an equivalence proof, which puts its row ahead of the
# rows that only simulate when there are no run times of an earlier run
PROOF_GUESS_S = 300
# A proof from reset names its module as MODULE@reset, and ABC stops it here
REACH_MARK = "@reset"
REACH_LIMIT_S = 300
LOG_TAIL = 1 << 20
DONE = ("killed", "equivalent", "waived", "open", "no build", "line gone")

# -----------------------------------------------------------------------------
# Test of each unit
# -----------------------------------------------------------------------------
# A unit missing here takes the entry of its group (ao_setup_clip takes
# ao_setup), and failing that the default.
UNIT_TESTS = {
    "ao_arbiter": "unit_arbiter_*",
    "ao_rmw": "unit_rmw_*,top_saturate",
    "ao_screen": "top_rejects",
    "ao_crc8": "top_rejects,sorter_robust",
    "ao_regs": "top_markers,top_rejects",
    "ao_axil_slave": "unit_regs_control_*,top_markers",
    "ao_control": "top_markers,top_framing",
    "ao_hostmem": "top_markers,top_smoke_4lane",
    "ao_setup": "top_corners,top_steep,top_smoke_4lane",
    "ao_sweep": "top_framing,top_markers",
    "ao_sweep_update": "top_smoke_4lane,top_framing,top_update_saturate",
    "ao_return": "top_smoke_4lane,top_smoke_4lane_lat2",
    "ao_lane_scale": "top_sens",
    "ao_sweep_sens": "top_sens",
    "ao_sorter_input": "sorter_robust,sorter_dead_input,sorter_smoke",
    "ao_sorter_merge": "sorter_smoke,sorter_equal_times,sorter_inputs8",
    "ao_sorter_merge_node": "unit_sorter_merge_node_*,sorter_smoke",
    "ao_sorter_window": "sorter_window_edges,sorter_multiples,sorter_smoke",
    "ao_sorter_delayed": "sorter_delay_limits,sorter_energy_delayed,sorter_smoke",
    "ao_sorter_queue": "sorter_smoke,sorter_stall_burst,sorter_delay_limits,"
                       "sorter_delay_limits_depth64",
    "ao_sorter_pair": "unit_sorter_pair_*,sorter_multiples",
    "ao_sorter_format": "sorter_smoke,sorter_flush_open,sorter_mark_reseed",
    "ao_sorter_regs": "sorter_registers,sorter_counters,sorter_smoke",
    "ao_motion": "motion_random_poses,motion_edges,unit_motion_intersect,unit_motion_rebin",
    "ao_motion_screen": "motion_sequence,motion_robust,motion_smoke",
    "ao_motion_pose": "motion_marks,motion_pose_checks,motion_full_queue,motion_run_pause",
    "ao_motion_pose_matrix": "motion_random_poses,motion_pose_checks",
    "ao_motion_endpoint": "motion_identity,motion_random_poses",
    "ao_motion_intersect": "unit_motion_intersect,motion_edges,motion_random_poses",
    "ao_motion_rebin": "unit_motion_rebin,motion_edges,motion_random_poses",
    "ao_motion_format": "motion_stall_full,motion_robust,motion_smoke",
    "ao_motion_regs": "motion_registers,motion_counters,motion_register_meet,motion_marks",
}
DEFAULT_TEST = "top_smoke_4lane"


def group_of(unit):
    """The longest UNIT_TESTS or GROUP_MIN key that the unit is or extends."""
    keys = [k for k in set(UNIT_TESTS) | set(GROUP_MIN)
            if unit == k or unit.startswith(k + "_")]
    return max(keys, key=len) if keys else unit


def block_of(unit):
    """The companion block of a unit, or None for a unit of the kernel."""
    return next((b for b in BLOCK_MIN if unit.startswith(b + "_")), None)


def tests_for(unit):
    return UNIT_TESTS.get(unit, UNIT_TESTS.get(group_of(unit), DEFAULT_TEST))


CONTROL = re.compile(
    r"(?i:state|valid|ready|count|cnt|credit|ptr|pointer|full|empty|idle|busy|"
    r"grant|done|pending|barrier|take|push|pop|match|request|accept|ack|start|"
    r"last|enable|_en\b|run|flush|clear|stall|err|irq|sticky|seq|drain|issue|"
    r"fire|phase|marker|head|found|sel|mode|wait|open|resync|reject|bad|dirty|"
    r"settle|hold|prefer)|\bST_")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|input|output|inout|parameter|localparam|"
                  r"genvar|integer|module|endmodule|function|endfunction|task|"
                  r"endtask|generate|endgenerate|for\s*\(|\$)")
OPERAND = re.compile(r"[\w)\]}']")
ASSIGN = re.compile(r"(?<![=!<>])<?=(?!=)")
# Lines on forwarding, saturation, matching pointers, slot tags and rounding
FOCUS = re.compile(r"(?i)fwd|forward|bypass|satur|clamp|ptr|pointer|slot|round|rnd|"
                   r"(?:\b|_)(?:sat|tag)(?:\b|_)")
SENS_BLOCKS = re.compile(r"begin\s*:\s*(g_sens|g_no_fwd)\b")

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
BINARY = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
    ("!= to ==", r"!=(?!=)", "=="),
    ("< to <=", r"(?<![<])<(?![<=])", "<="),
    ("> to >=", r"(?<![>=-])>(?![>=])", ">="),
    (">= to >", r"(?<![>])>=", ">"),
    ("+ to -", r"(?<!\+)\+(?![+:])", "-"),
    ("- to +", r"(?<!-)-(?![-:>])", "+"),
    ("& to |", r"(?<![&~])&(?![&])", "|"),
    ("| to &", r"(?<![|~])\|(?![|])", "&"),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
]
OTHER = [
    ("~ removed", r"~(?![&|^])", ""),
    ("! removed", r"!(?!=)", ""),
    ("1'b1 to 1'b0", r"(?<!\w)1'b1(?!\w)", "1'b0"),
    ("1'b0 to 1'b1", r"(?<!\w)1'b0(?!\w)", "1'b1"),
]


def in_range(code, pos):
    """True inside a [msb:lsb] range."""
    depth, start = 0, None
    for i in range(pos, -1, -1):
        if code[i] == "]":
            depth += 1
        elif code[i] == "[":
            if depth == 0:
                start = i
                break
            depth -= 1
    if start is None:
        return False
    end = code.find("]", pos)
    body = code[start:end if end >= 0 else len(code)]
    return re.search(r"(?<![+-]):", body) is not None


def sites(code):
    """Every (operator, start, end, replacement) right of the assignment."""
    found = []
    assign = ASSIGN.search(code)
    lhs = assign.start() if assign and not re.match(r"\s*(if|end|case)\b", code) else 0
    for name, pattern, new in BINARY:
        for m in re.finditer(pattern, code):
            before = code[:m.start()].rstrip()
            if before and OPERAND.match(before[-1]) and not in_range(code, m.start()):
                found.append((name, m.start(), m.end(), new))
    for name, pattern, new in OTHER:
        for m in re.finditer(pattern, code):
            found.append((name, m.start(), m.end(), new))
    for m in re.finditer(r"(\w)\[([^\[\]:]+)\]", code):
        found.append(("index + 1", m.start(2), m.end(2), m.group(2) + " + 1"))
    m = re.search(r"\bif\s*\(", code)
    if m:
        depth = 0
        for i in range(m.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[i], 0)
            if depth == 0:
                inner = code[m.end():i]
                found.append(("if negated", m.end(), i, "!(" + inner + ")"))
                break
    counts = [m.span() for m in re.finditer(r"\{\s*\([^()]*\)\s*\{", code)]
    return [site for site in found if site[1] >= lhs
            and not any(a <= site[1] < b for a, b in counts)]


sens_only = set()


def candidates():
    """Lines of every unit that carry a mutable operator, with their class."""
    pool = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "ao_*.v"))):
        name = os.path.basename(path)
        if name in EXCLUDED:
            continue
        body, sens_depth, reset_depth = False, 0, 0
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                code = line.split("//", 1)[0].rstrip()
                if not body:
                    body = code.strip() == ");"
                    continue
                if sens_depth:
                    sens_only.add("rtl/%s:%d" % (name, number))
                    for token in re.findall(r"\b(?:begin|end)\b", code):
                        sens_depth += 1 if token == "begin" else -1
                        if not sens_depth:
                            break
                elif SENS_BLOCKS.search(code):
                    sens_only.add("rtl/%s:%d" % (name, number))
                    sens_depth = 1
                if reset_depth:
                    for token in re.findall(r"\b(?:begin|end)\b", code):
                        reset_depth += 1 if token == "begin" else -1
                        if not reset_depth:
                            break
                    continue
                if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
                    reset_depth = 1 if re.search(r"\bbegin\b", code) else 0
                    continue
                if not code.strip() or SKIP.match(code) or "unused" in code \
                        or re.search(r"\bbegin\s*:", code):
                    continue
                if re.match(r"\s*(wire|reg)\b", code) and "=" not in code:
                    continue
                if sites(code):
                    pool.append({"site": "rtl/%s:%d" % (name, number), "unit": name[:-2],
                                 "class": "control" if CONTROL.search(code) else "data",
                                 "focus": FOCUS.search(code) is not None})
    return pool


def random_source(seed):
    path = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    block, data = seed.encode(), bytearray()
    while len(data) < 1 << 20:
        block = hashlib.sha256(block).digest()
        data += block
    with open(path, "wb") as handle:
        handle.write(data)
    return path


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [l.rstrip("\n") for l in handle if l.strip() and not l.startswith("#")]
    return [dict(zip(COLUMNS, l.split("\t"))) for l in lines[1:]]


def write_rows(rows):
    with open(TABLE, "w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def draw(args):
    rows = []
    for row in read_rows():
        if row["result"] not in ("no build", "line gone") and not locate(row, ROOT):
            print("%s: line gone" % row["id"])
            row["result"] = "line gone"
        if row["result"] not in ("no build", "line gone"):
            rows.append(row)
    taken = {"%s:%s" % (r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in read_rows()] + [0]) + 1
    pool = {c["site"]: c for c in candidates()}
    shuffled = subprocess.run(["shuf", "--random-source=" + random_source(args.seed)],
                              input="\n".join(sorted(pool)) + "\n", text=True,
                              capture_output=True, check=True).stdout.split()
    order = [pool[site] for site in shuffled]
    if args.units:
        order = [c for c in order if any(fnmatch.fnmatch(c["unit"], u)
                                         for u in args.units.split(","))]
    scratch = os.path.join(ROOT, "build", "mutants", "draw")

    def line_of(site):
        path, number = site.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            return handle.readlines()[int(number) - 1].split("//", 1)[0].rstrip()

    def add(candidate):
        """Draws the fault of one line, or returns False when it does not build."""
        nonlocal next_id
        site, code = candidate["site"], line_of(candidate["site"])
        path, number = site.rsplit(":", 1)
        taken.add(site)
        if any(r["file"] == path and r["old"] == code.strip() for r in rows):
            return False
        pick = random.Random(site)
        operator = pick.choice(sorted({s[0] for s in sites(code)}))
        _, start, end, new = pick.choice([s for s in sites(code) if s[0] == operator])
        row = {"id": "M%02d" % next_id, "unit": candidate["unit"], "file": path,
               "line": number, "class": candidate["class"], "operator": operator,
               "old": code.strip(), "new": (code[:start] + new + code[end:]).strip(),
               "test": "top_sens" if site in sens_only else tests_for(candidate["unit"]),
               "result": "not run"}
        shutil.rmtree(scratch, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(scratch, "rtl"))
        if apply(row, scratch) != "ok":
            print("%s does not build, skipped" % site)
            return False
        rows.append(row)
        next_id += 1
        return True

    def count(unit=None, kind=None, focus=None, block=False):
        return sum((unit is None or r["unit"] == unit) and (kind is None or r["class"] == kind)
                   and (focus is None or (FOCUS.search(r["old"]) is not None) == focus)
                   and (block is False or block_of(r["unit"]) == block)
                   for r in rows)

    def draw_one(unit):
        """The next shuffled line of a unit, a focus line while the unit has
        fewer than FOCUS_PER_UNIT, then the class that is behind in its block
        (the kernel or a companion block)."""
        block = block_of(unit)
        while True:
            free = [c for c in order if c["unit"] == unit and c["site"] not in taken]
            if not free:
                return False
            if count(unit, focus=True) < FOCUS_PER_UNIT and any(c["focus"] for c in free):
                free = [c for c in free if c["focus"]]
            behind = "control" if 2 * count(kind="control", block=block) \
                < count(block=block) + 1 else "data"
            free = [c for c in free if c["class"] == behind] or free
            if add(free[0]):
                return True

    # unit minimums
    units = sorted({c["unit"] for c in order})
    for unit in units:
        while count(unit) < UNIT_MIN_OF.get(unit, UNIT_MIN) and draw_one(unit):
            pass

    # group minimums, from the unit of the group with the fewest rows
    for group, least in sorted(GROUP_MIN.items()):
        members = [u for u in units if group_of(u) == group]
        while members and sum(group_of(r["unit"]) == group for r in rows) < least:
            unit = min(members, key=lambda u: (count(u), u))
            if not draw_one(unit):
                members.remove(unit)

    # companion block minimums, from the unit of the block with the fewest rows
    for block, least in sorted(BLOCK_MIN.items()):
        members = [u for u in units if block_of(u) == block]
        while members and count(block=block) < least:
            unit = min(members, key=lambda u: (count(u), u))
            if not draw_one(unit):
                members.remove(unit)

    # at least half control, in the kernel and in every companion block
    for block in [None] + sorted(BLOCK_MIN):
        for candidate in order:
            if 2 * count(kind="control", block=block) >= count(block=block):
                break
            if block_of(candidate["unit"]) == block and candidate["class"] == "control" \
                    and candidate["site"] not in taken:
                add(candidate)

    rows.sort(key=lambda r: int(r["id"][1:]))
    write_rows(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))
    return 0


# -----------------------------------------------------------------------------
# Copies and runs
# -----------------------------------------------------------------------------
def locate(row, tree):
    """File and line index of a row's line in a tree, or None when it is gone."""
    path = os.path.join(tree, row["file"])
    lines = open(path).readlines() if os.path.exists(path) else []
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].split("//", 1)[0].strip() == row["old"]:
        return path, index
    # A line may have moved within its file, where the copy nearest its old
    # place is taken, or into a file split off it, where it must be unique
    same = [i for i, l in enumerate(lines) if l.split("//", 1)[0].strip() == row["old"]]
    if same:
        return path, min(same, key=lambda i: (abs(i - index), i))
    names = sorted(glob.glob(os.path.join(tree, glob.escape(row["file"][:-2]) + "_*.v")))
    moved = [(name, i) for name in names
             for i, l in enumerate(open(name)) if l.split("//", 1)[0].strip() == row["old"]]
    return moved[0] if len(moved) == 1 else None


def apply(row, copy):
    """Writes the fault into a copy and elaborates it."""
    found = locate(row, copy)
    if not found:
        return "line gone"
    path, index = found
    lines = open(path).readlines()
    original = lines[index]
    indent = original[:len(original) - len(original.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    build = "sens" if row["test"] == "top_sens" else block_of(row["unit"])[3:] \
        if block_of(row["unit"]) else "recon"
    lint = subprocess.run("slang --quiet -Irtl/include -f rtl/%s.f --top ao_%s"
                          % (build, build), shell=True, cwd=copy,
                          capture_output=True, text=True)
    return "ok" if lint.returncode == 0 else "no build"


def make_copy(row, build):
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    os.makedirs(os.path.join(copy, "logs"))
    return copy, "clean" if row["id"] == "clean" else apply(row, copy)


def simulate(test, copy, cases):
    """Runs one suite test in a copy: pass, fail, no build or timeout."""
    log = os.path.join(copy, "logs", test["name"] + ".log")
    # A mutant can flood the log, so only its tail is kept
    command = "set -o pipefail; (%s) 2>&1 | tail -c %d" % (
        run_tests.command(test, copy, cases), LOG_TAIL)
    try:
        with open(log, "w") as handle:
            process = subprocess.Popen(["bash", "-c", command], cwd=copy, stdout=handle,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                process.wait(timeout=RUN_TIMEOUT_S)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                raise
        with open(log, errors="replace") as handle:
            text = handle.read()
        summary = re.findall(r"(\d+) passed, (\d+) failed", text)
        passed = (process.returncode == 0 and "TEST FAILED" not in text
                  and ("TEST PASSED" in text
                       or (summary and all(int(f) == 0 and int(p) > 0
                                           for p, f in summary))))
        if passed and test["kind"] == "case":
            passed, report = run_tests.ratio_check(test, copy, cases)
            with open(log, "a") as handle:
                handle.write(report)
        # The sorter testbench names its case first, and the unit benches of the
        # sorter report each error, so a run that printed either has elaborated
        started = re.search(r"^(\d+ cycles|tb_\w+: |case |ERROR @|TEST FAILED)", text, re.M)
        outcome = "pass" if passed else "fail" if started else "no build"
    except subprocess.TimeoutExpired:
        text, outcome = "", "timeout"
        with open(log, "a") as handle:
            handle.write("time-out after %d s\n" % RUN_TIMEOUT_S)
    cycles = re.search(r"^(\d+) cycles\b", text, re.M)
    return outcome, int(cycles.group(1)) if cycles else 0


def prove(row, spec, clean, copy):
    """Equivalence of a surviving mutant with the clean unit, at the pnr size."""
    module, _, nets = spec.partition(":")
    nets, _, settings = nets.partition(":")
    reach, cuts = module.endswith(REACH_MARK), []
    if reach:
        module = module[:-len(REACH_MARK)]
        cuts = [net[1:] for net in nets.split("+") if net.startswith("!")]
        nets = "+".join(net for net in nets.split("+") if not net.startswith("!"))
    # A unit of a companion block is read from that block's list at its
    # default parameters, because the pnr size is the kernel's
    top = block_of(module) or "ao_recon"
    files = [l.strip() for l in open(os.path.join(ROOT, "rtl", top[3:] + ".f"))
             if l.strip().startswith("rtl/") and not l.strip().endswith(top + ".v")]
    known = re.findall(r"parameter\s+integer\s+(\w+)",
                       open(os.path.join(ROOT, "rtl", module + ".v")).read())
    sizes = {name: value for name, value in re.findall(
        r"CFG_(\w+)\s*=\s*(\d+);", open(os.path.join(
            ROOT, "rtl", "include", "ao_size_pnr.vh")).read())
        if name in known and not block_of(module)}
    sizes.update(item.split("=", 1) for item in settings.split("+") if item)
    script = []
    for side, tree in (("gold", clean), ("gate", copy)):
        script += ["read_verilog -sv -I %s/rtl/include %s" % (
                       tree, " ".join(os.path.join(tree, f) for f in files)),
                   "chparam %s %s" % (" ".join("-set %s %s" % item
                                               for item in sorted(sizes.items())), module)
                   if sizes else "",
                   "prep -flatten -top %s" % module, "memory_map", "async2sync",
                   "opt_clean", "rename -top %s" % side, "design -stash %s" % side]
    script += ["design -copy-from %s -as %s %s" % (side, side, side) for side in ("gold", "gate")]
    # The mutated nets differ by construction, so they are not paired by name
    for side in ("gold", "gate") if nets else ():
        script += ["rename -hide " + " ".join("%s/w:%s" % (side, net) for net in nets.split("+"))]
    script += ["equiv_make gold gate equiv", "hierarchy -top equiv"]
    if reach:
        return prove_reach(script, copy, cuts)
    script += ["equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"]
    with open(os.path.join(copy, "equiv.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", "logs/equiv.log", "equiv.ys"], cwd=copy,
                            capture_output=True, text=True)
    return "equivalent" if result.returncode == 0 else "survived"


def prove_reach(script, copy, cuts):
    """Equivalence on every run from reset, by ABC's scorr and pdr.

    Every pair of nets is a cut: both copies read the gold net, and the
    trigger rises when the two drivers of a pair differ. While no pair has
    differed, the cut copies run as the whole units do, so a trigger that
    never rises proves the units equal. The run starts after a clock edge
    with rst_n low, before which registers without reset hold zero in both
    copies. Every input is free after that, rst_n included, and an x
    constant reads as zero in both copies. A cut net is driven by a free
    input, which can only add runs. A difference, a time-out or an undecided
    proof leaves the row a survivor."""
    # Merging the logic that both copies share leaves the fault's cone
    script += ["opt_merge -share_all", "opt_clean",
               "equiv_miter -trigger reach equiv", "equiv_remove -gold reach",
               "delete -port reach/o:* reach/w:trigger %d", "hierarchy -top reach"]
    script += ["select -assert-min 1 reach/w:%s" % net for net in cuts]
    script += ["cutpoint " + " ".join("reach/w:%s" % net for net in cuts)] if cuts else []
    script += ["opt_clean", "sim -clock clk -resetn rst_n -rstlen 2 -n 1 -zinit -w reach",
               "dffunmap", "techmap", "opt_expr", "opt_clean", "aigmap", "opt_clean",
               "setundef -zero", "write_aiger -zinit reach.aig"]
    with open(os.path.join(copy, "reach.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    build = subprocess.run(["yosys", "-q", "-l", "logs/reach.log", "reach.ys"], cwd=copy,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return "survived"
    try:
        check = subprocess.run(["yosys-abc", "-c", "read_aiger reach.aig; strash; scorr; "
                                "write_aiger reduced.aig; pdr -T %d" % REACH_LIMIT_S],
                               cwd=copy, capture_output=True, text=True,
                               timeout=REACH_LIMIT_S + 60)
        text = check.stdout + check.stderr + "exit %d\n" % check.returncode
        # pdr calls a trigger that scorr has already tied to zero undecided
        with open(os.path.join(copy, "reduced.aig"), "rb") as handle:
            lines = handle.read().split(b"\n")
        latches = int(lines[0].split()[3])
        constant = lines[1 + latches].strip() == b"0"
        proved = check.returncode == 0 and (
            constant or re.search(r"^Property proved\.", text, re.M))
    except (subprocess.TimeoutExpired, OSError, IndexError, ValueError):
        text, proved = "time-out or no reduced model\n", False
    with open(os.path.join(copy, "logs", "reach.log"), "a") as handle:
        handle.write(text + ("proved\n" if proved else "not proved\n"))
    return "equivalent" if proved else "survived"


def print_counts(rows):
    """Rows of every block and of the whole run, by result."""
    kinds = ["killed", "equivalent", "waived", "open"]
    others = sorted({r["result"] for r in rows} - set(kinds))
    print("%-8s %5s %s" % ("block", "rows", " ".join("%10s" % k for k in kinds + others)))
    for block in [None] + sorted(BLOCK_MIN) + ["all"]:
        share = [r for r in rows if block == "all" or block_of(r["unit"]) == block]
        if share:
            label = "all" if block == "all" else (block or "ao_kernel")[3:]
            print("%-8s %5d %s" % (label, len(share), " ".join(
                "%10d" % sum(r["result"] == k for r in share) for k in kinds + others)))


def run(args):
    rows = read_rows()
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    if args.pending:
        rows = [r for r in rows if r["result"] not in DONE]
    subset = len(rows) < len(read_rows())
    suite = {t["name"]: t for t in run_tests.parse_suite(os.path.join(ROOT, args.suite))}
    build = os.path.join(ROOT, args.build)
    os.makedirs(build, exist_ok=True)

    def tests_of(row):
        """Suite tests of a row, or None when one of its names is missing."""
        tests = []
        for pattern in row["test"].split(","):
            found = [n for n in sorted(suite) if re.fullmatch(pattern.replace("*", ".*"), n)]
            if not found:
                return None
            tests += [dict(suite[n]) for n in found]
        return tests

    # -------------------------------------------------------------------------
    # Jobs: cases, clean runs, then the rows that wait on them
    # -------------------------------------------------------------------------
    # Every row runs only after the clean runs of its own tests, which set its
    # watchdog. Without the run times of an earlier run, rows with a proof
    # and rows whose tests ran longest on the clean copy start first.
    start = time.time()
    cases = os.path.join(ROOT, args.cases)
    times_path = os.path.join(build, "times.json")
    times = jobs.load_times(times_path)
    needed = {}
    for row in rows:
        for test in tests_of(row) or []:
            needed[test["name"]] = test
    writers = run_tests.case_jobs(list(needed.values()), cases, times)
    clean, _ = make_copy({"id": "clean"}, build)
    limits, broken = {}, []

    def clean_run(test):
        writer = writers.get(test.get("case"))
        if writer is not None and not writer.ok:
            return "no case", 0
        return simulate(test, clean, cases)

    cleans = {}
    for name, test in needed.items():
        writer = writers.get(test.get("case"))
        cleans[name] = jobs.Job("clean " + name, lambda test=test: clean_run(test),
                                after=[writer] if writer else [],
                                estimate=times.get("clean " + name, 0.0))

    def judge(row):
        if not tests_of(row):
            return "no test"
        copy, state = make_copy(row, build)
        if state != "ok":
            return state
        outcomes = []
        for test in tests_of(row):
            if limits.get(test["name"]):
                test["plusargs"] = ",".join(
                    p for p in (test.get("plusargs", ""),
                                "+max_cycles=%d" % limits[test["name"]]) if p)
            outcomes.append(simulate(test, copy, cases)[0])
            if outcomes[-1] == "fail":
                break
        for verdict, label in (("fail", "killed"), ("no build", "no build"),
                               ("timeout", "timeout")):
            if verdict in outcomes:
                return label
        if row["id"] in proofs:
            return prove(row, proofs[row["id"]], clean, copy)
        return "survived"

    def guess(row, after):
        if row["id"] in times:
            return times[row["id"]]
        return (PROOF_GUESS_S if row["id"] in proofs else 0.0) + \
            sum(job.seconds for job in after)

    proofs = dict(p.split(":", 1) for p in args.prove.split(",") if p)
    waived = set(args.waive.split(",")) if args.waive else set()
    listed = set(args.open.split(",")) if args.open else set()
    judges = {}
    for row in rows:
        after = [cleans[t["name"]] for t in tests_of(row) or []]
        judges[row["id"]] = jobs.Job(row["id"], lambda row=row: judge(row), after=after,
                                     estimate=lambda row=row, after=after: guess(row, after))
    order = list(writers.values()) + list(cleans.values()) + list(judges.values())
    by_id = {row["id"]: row for row in rows}
    bad = []

    def report(job):
        if job.name.startswith("case "):
            if not run_tests.case_report(job):
                bad.append(job.name)
            return
        if job.name.startswith("clean "):
            name = job.name[6:]
            outcome, cycles = job.result if job.ok else ("error", 0)
            limits[name] = WATCHDOG_FACTOR * cycles
            print("CLEAN %-40s %-8s %6.1f s" % (name, outcome, job.seconds), flush=True)
            if outcome != "pass":
                broken.append(name)
                print("FAIL clean %s: %s%s" % (name, outcome,
                                               "" if job.ok else "\n" + job.error), flush=True)
            return
        row = by_id[job.name]
        result = job.result if job.ok else "error"
        if result == "survived" and row["id"] in waived:
            result = "waived"
        elif result == "survived" and row["id"] in listed:
            result = "open"
        row["result"] = result
        print("%-4s %-17s %-8s %-14s %-11s %6.1f s" % (
            row["id"], row["unit"], row["class"], row["operator"], result, job.seconds),
            flush=True)
        if not job.ok:
            print(job.error, flush=True)
        if result not in DONE:
            bad.append(row["id"])

    slots = jobs.Slots(args.jobs)
    jobs.run(order, slots, report)
    jobs.save_times(times_path, order, times)
    bad = broken + bad
    if not subset:
        write_rows(rows)
    else:
        done = {r["id"]: r for r in rows}
        write_rows([done.get(r["id"], r) for r in read_rows()])
    units = {r["id"]: r["unit"] for r in read_rows()}
    for block in [None] + sorted(BLOCK_MIN):
        if sum(block_of(units.get(w, "")) == block for w in waived) > 2:
            bad.append("more than two waivers in %s" % (block or "the kernel"))
    print_counts(rows)
    print("not passed: %s" % (" ".join(bad) or "none"))
    still_open = [r["id"] for r in rows if r["result"] == "open"]
    if still_open:
        print("open survivors, listed known issues: %s" % " ".join(still_open))
    print(jobs.total_line("mutants", order, slots, start))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p = sub.add_parser("draw")
    p.add_argument("--seed", default="anchoveta-osem mutants")
    p.add_argument("--units", default="", help="unit patterns to draw from")
    p = sub.add_parser("run")
    p.add_argument("--suite", default="dv/tests/suite.txt")
    p.add_argument("--build", default="build/mutants")
    p.add_argument("--cases", default=run_tests.CASES,
                   help="folder of generated cases, shared by the runners")
    p.add_argument("--jobs", type=int, default=8)
    p.add_argument("--only", default="", help="ID,ID,... rows to run")
    p.add_argument("--pending", action="store_true", help="rows not yet resolved")
    p.add_argument("--waive", default="")
    p.add_argument("--open", default="", help="survivors listed as known issues")
    p.add_argument("--prove", default="",
                   help="ID:MODULE[@reset]:NET+NET[:PARAM=VALUE+...],... survivors "
                   "to prove equivalent, from every state where the pairs agree or "
                   "with @reset from reset, where a net !NET is cut")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
