# =============================================================================
# session.py : motion corrector script writer beside the model
# =============================================================================
import copy
import json
import os

import numpy as np

from . import fields as fd
from .model import Motion


class CaseError(Exception):
    pass


class Session:
    """Writes the testbench script and its data files while it drives the
    model, so that every expected word and register value comes from it."""

    def __init__(self, desc, outdir):
        self.desc = desc
        self.outdir = outdir
        self.model = Motion()
        self.rng = np.random.default_rng(desc.get("seed", 1))
        os.makedirs(outdir, exist_ok=True)
        self.lines = ["# motion case %s" % desc["name"]]
        self.event_segments = 0
        self.pose_segments = 0
        self.expects = []
        self.expect_start = None
        self.summary = dict(name=desc["name"], words_fed=0, poses_fed=0,
                            words_out=0)

    # -------------------------------------------------------------------------
    # Lines and files
    # -------------------------------------------------------------------------
    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))

    def comment(self, text):
        self.lines.append("# " + text)

    def path(self, name):
        return os.path.join(self.outdir, name)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    @staticmethod
    def address(reg):
        return fd.REG[reg] if isinstance(reg, str) else reg

    def write(self, reg, data, expect=None, strb=0xF):
        addr = self.address(reg)
        resp = self.model.write(addr, data, strb)
        if expect is not None and resp != expect:
            raise CaseError("write %03x %08x answers %d, the case wants %d"
                            % (addr, data, resp, expect))
        self.emit("write", "%03x" % addr, "%08x" % (data & 0xFFFFFFFF), "%x" % strb, resp)
        return resp

    def read(self, reg, mask=0xFFFFFFFF):
        addr = self.address(reg)
        resp, value = self.model.read(addr)
        self.emit("read", "%03x" % addr, "%08x" % (value & mask), "%08x" % mask, resp)
        return value

    def configure(self, regs):
        for name, value in regs.items():
            self.write(name, value, expect=fd.OKAY)

    def read_counter(self, k):
        base = fd.COUNTER_BASE + 8 * k
        self.read(base)
        self.read(base + 4)

    def counters(self):
        self.comment("counters")
        for k in range(fd.COUNTER_END):
            self.read_counter(k)

    def deposit(self, k, value):
        self.model.deposit(k, value)
        self.emit("deposit", k, "%012x" % (value & fd.COUNTER_MAX))

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------
    def expect(self):
        self.close_expect()
        self.expect_start = (len(self.model.out), len(self.expects))
        self.emit("expect", len(self.expects))
        self.expects.append(None)

    def close_expect(self, extra=None):
        if self.expect_start is None:
            return
        first, seg = self.expect_start
        words = self.model.out[first:]
        if extra is not None:
            words = words + extra
        self.expects[seg] = words
        self.expect_start = None

    def events(self, words, late_marks=()):
        """Offer words on s_axis_event. The testbench feeds them in the
        background, and wait_events waits until all are taken."""
        seg = self.event_segments
        self.event_segments += 1
        with open(self.path("events_%d.hex" % seg), "w") as handle:
            for word in words:
                handle.write("%032x\n" % word)
        self.model.feed(words, late_marks)
        self.emit("events", seg)
        self.summary["words_fed"] += len(words)

    def pose_file(self, words):
        seg = self.pose_segments
        self.pose_segments += 1
        with open(self.path("poses_%d.hex" % seg), "w") as handle:
            for word in words:
                handle.write("%064x\n" % word)
        self.summary["poses_fed"] += len(words)
        return seg

    def poses(self, words, model=True):
        """Offer pose words on s_axis_pose. The testbench feeds them in the
        background, and the model takes them as the queue makes room, as the
        hardware does. model=False leaves the model to a case that has
        already offered them in the order the hardware will see."""
        seg = self.pose_file(words)
        if model:
            self.model.offer_poses(words)
        self.emit("poses", seg)
        return seg

    def wait_events(self):
        self.emit("wait_events")

    def wait_poses(self):
        if self.model.pending_count():
            raise CaseError("%d poses can never be taken" % self.model.pending_count())
        self.emit("wait_poses")

    def wait_idle(self, limit=100000):
        self.emit("poll", "%03x" % fd.REG["STATUS"], "%08x" % fd.STATUS_IDLE,
                  "%08x" % fd.STATUS_IDLE, limit)

    def wait_cycles(self, cycles):
        self.emit("wait_cycles", int(cycles))

    def stall(self, percent):
        self.emit("stall", int(percent))

    def expect_done(self, limit=None):
        if limit is None:
            limit = 20000 + 20 * (len(self.model.out) + self.summary["words_fed"])
        self.emit("expect_done", int(limit))

    def run(self):
        self.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY)

    def stop(self):
        self.write("CTRL", 0, expect=fd.OKAY)

    def drain(self):
        """Every word taken and written, then RUN cleared on an idle block."""
        self.wait_events()
        self.wait_poses()
        self.expect_done()
        self.wait_idle()
        self.stop()

    def reset(self, cycles=10):
        """A reset with work in flight: the sinks check the prefix of the
        open list that was received before the reset."""
        self.close_expect()
        self.model.reset()
        self.emit("reset", int(cycles))

    # -------------------------------------------------------------------------
    # End
    # -------------------------------------------------------------------------
    def check_balance(self):
        words, poses = fd.balance_errors(self.model.counters)
        if words or poses:
            raise CaseError("counter balance off by %d words and %d poses" % (words, poses))

    def finish(self):
        self.close_expect()
        self.emit("end")
        for seg, words in enumerate(self.expects):
            with open(self.path("out_%d.hex" % seg), "w") as handle:
                for word in words:
                    handle.write("%032x\n" % word)
        with open(self.path("script.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        model = self.model
        self.summary["words_out"] = len(model.out)
        self.summary["expect_lists"] = len(self.expects)
        self.summary["counters"] = {name: model.counters[k]
                                    for k, name in enumerate(fd.COUNTERS)
                                    if model.counters[k]}
        with open(self.path("summary.json"), "w") as handle:
            json.dump(self.summary, handle, indent=1, sort_keys=True)
            handle.write("\n")
        return self

    def snapshot(self):
        return copy.deepcopy(self.model)
