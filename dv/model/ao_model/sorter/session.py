# =============================================================================
# session.py : sorter script writer beside the model
# =============================================================================
import copy

import numpy as np

from ..script import RegisterScript
from . import fields as fd
from .model import Sorter


class CaseError(Exception):
    pass


class Session(RegisterScript):
    FIELDS = fd

    def __init__(self, desc, outdir):
        self.desc = desc
        self.inputs = desc.get("inputs", 4)
        self.model = Sorter(self.inputs, desc.get("mult_max", 4),
                            desc.get("opener_depth", 32))
        self.rng = np.random.default_rng(desc.get("seed", 1))
        super().__init__(outdir, "# sorter case %s, INPUTS %d, MULT_MAX %d, OPENER_DEPTH %d"
                         % (desc["name"], self.inputs, self.model.mult_max,
                            self.model.opener_depth))
        self.feeds = 0
        self.splits = 0
        self.label = ""
        self.expects = []
        self.expect_start = None
        self.fed_words = [0] * self.inputs
        self.deposited = False
        self.summary = dict(name=desc["name"], inputs=self.inputs,
                            mult_max=self.model.mult_max,
                            opener_depth=self.model.opener_depth, feeds=0,
                            words_fed=0, prompt_words=0, delayed_words=0)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def write(self, reg, data, expect=None, strobe=0xF):
        addr = self.address(reg)
        resp = self.model.write(addr, data, strobe)
        if expect is not None and resp != expect:
            raise CaseError("write %03x %08x strobes %x answers %d, the case wants %d"
                            % (addr, data, strobe, resp, expect))
        self.emit("write", "%03x" % addr, "%08x" % (data & 0xFFFFFFFF), resp,
                  *([] if strobe == 0xF else ["%x" % strobe]))
        if addr == fd.REG["CTRL"] and data & fd.CTRL_COUNTER_CLEAR \
                and strobe & 1 and resp == fd.OKAY:
            self.fed_words = [0] * self.inputs
            self.deposited = False
        return resp

    def poll(self, reg, data, mask, limit=100000):
        self.emit("poll", "%03x" % self.address(reg), "%08x" % data,
                  "%08x" % mask, limit)

    def counters(self, ks=None):
        self.comment("counters")
        for k in (ks if ks is not None else fd.mapped_counters(self.inputs)):
            self.read_counter(k)

    def deposit(self, k, value):
        self.model.deposit(k, value)
        self.deposited = True
        self.emit("deposit", k, "%012x" % (value & fd.COUNTER_MAX))

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------
    def expect(self):
        self.close_expect()
        self.expect_start = (len(self.model.prompt_out),
                             len(self.model.delayed_out), len(self.expects))
        name = "%s%d" % (self.label, len(self.expects))
        self.emit("expect", name)
        self.expects.append([name, None])

    def close_expect(self, extra=None):
        if self.expect_start is None:
            return
        p0, d0, seg = self.expect_start
        prompt = self.model.prompt_out[p0:]
        delayed = self.model.delayed_out[d0:]
        if extra is not None:
            prompt = prompt + extra[0]
            delayed = delayed + extra[1]
        self.expects[seg][1] = (prompt, delayed)
        self.expect_start = None

    def offer(self, streams, nogap=False):
        """Words queued on the inputs; the model takes them with take()."""
        streams = [list(s) for s in streams] + \
            [[] for _ in range(self.inputs - len(streams))]
        seg = "%s%d" % (self.label, self.feeds)
        self.feeds += 1
        for n, words in enumerate(streams):
            if words:
                self.write_hex("in%d_%s.hex" % (n, seg), words, 16)
        self.emit("feed", seg, "nogap" if nogap else "")
        self.lines[-1] = self.lines[-1].rstrip()
        self.summary["feeds"] += 1
        self.summary["words_fed"] += sum(len(s) for s in streams)
        return streams

    def take(self, streams):
        streams = [list(s) for s in streams] + \
            [[] for _ in range(self.inputs - len(streams))]
        for n, words in enumerate(streams):
            self.fed_words[n] += len(words)
        self.model.feed(streams)

    def feed(self, streams, nogap=False):
        self.take(self.offer(streams, nogap))

    def wait_fed(self):
        self.emit("wait_fed")

    def stall(self, prompt, delayed):
        self.emit("stall", int(prompt), int(delayed))

    def idle(self):
        """Leave RUN set with nothing fed until the timeouts have run out."""
        timeout = self.model.reg["TIMEOUT"]
        marked = self.model.idle()
        self.comment("idle, inputs %s time out" % (marked or "none"))
        self.wait_cycles((self.inputs + 1) * (timeout + 256) + 2000)
        return marked

    def expect_done(self, limit=None):
        if limit is None:
            limit = 200000 + 40 * (len(self.model.prompt_out)
                                   + len(self.model.delayed_out)
                                   + sum(self.fed_words))
        self.emit("expect_done", int(limit))

    def flush(self, limit=None):
        """RUN cleared, FLUSH, every expected word received, FLUSH_DONE."""
        if self.model.run:
            self.stop()
        self.write("CTRL", fd.CTRL_FLUSH, expect=fd.OKAY)
        self.expect_done(limit)
        self.poll("STICKY", fd.STICKY_FLUSH_DONE, fd.STICKY_FLUSH_DONE)
        self.model.flush_done()
        self.read("CTRL")
        self.read("STATUS")
        self.write("STICKY", fd.STICKY_FLUSH_DONE)

    def acquisition(self, segments, nogap=False, flush=True):
        """One expected list over several segments, each fed to the end."""
        self.expect()
        self.run()
        for streams in segments:
            self.feed(streams, nogap)
            self.wait_fed()
        if flush:
            self.flush()

    def reset(self, cycles=10):
        """A reset with work in flight: the open list is what a flush would
        have written, of which the sinks check the prefix received."""
        if self.expect_start is not None:
            shadow = copy.deepcopy(self.model)
            p0, d0 = len(shadow.prompt_out), len(shadow.delayed_out)
            shadow.flush()
            self.close_expect((shadow.prompt_out[p0:], shadow.delayed_out[d0:]))
        self.model.reset()
        self.fed_words = [0] * self.inputs
        self.deposited = False
        self.emit("reset", int(cycles))

    # -------------------------------------------------------------------------
    # Splits
    # -------------------------------------------------------------------------
    def split(self, n, counts, body, join=True):
        """Input n holds the words of its last feed, of which the design takes
        a number before RUN is cleared that the specification leaves open. The
        testbench counts them and runs, in place of the split line, the script
        that body(session, taken) writes for that count. Counts outside the
        list fail. With join, every script must leave one state, and the case
        goes on from it; otherwise only the end follows."""
        if self.expect_start is not None:
            raise CaseError("a split inside an open expected list")
        stem = "%ssplit%d" % (self.label, self.splits)
        self.splits += 1
        self.emit("split", n, stem)
        joined = None
        for taken in counts:
            shadow = copy.deepcopy(self)
            shadow.lines = ["# %s: input %d took %d words of its feed" % (stem, n, taken)]
            shadow.label = "%s_%d_" % (stem, taken)
            shadow.expects = []
            shadow.feeds = 0
            shadow.splits = 0
            body(shadow, taken)
            shadow.close_expect()
            shadow.write_lists()
            with open(self.path("%s_%d.txt" % (stem, taken)), "w") as handle:
                handle.write("\n".join(shadow.lines) + "\n")
            if join:
                if joined is None:
                    joined = shadow
                elif shadow.state() != joined.state():
                    raise CaseError("%s: the script for %d words leaves another state"
                                    % (stem, taken))
        self.summary.setdefault("splits", {})[stem] = [min(counts), max(counts)]
        if join:
            self.model = joined.model
            self.fed_words = joined.fed_words
            self.deposited = joined.deposited
        else:
            self.lines.append("# only the end follows")

    def state(self):
        """What a later script line can see of the model."""
        model = self.model
        return (list(model.counters), model.latch, list(model.seq), model.sticky,
                model.irq_enable, sorted(model.reg.items()), model.run,
                model.flush_pending, model.empty(), model.status(),
                model.mark_seeded, model.mark_shift, model.mark_index,
                [(p.seeded, p.time, p.run, p.quiet) for p in model.ports],
                list(self.fed_words), self.deposited)

    # -------------------------------------------------------------------------
    # End
    # -------------------------------------------------------------------------
    def write_lists(self):
        for name, lists in self.expects:
            prompt, delayed = lists
            for stem, words in (("prompt", prompt), ("delayed", delayed)):
                self.write_hex("%s_%s.hex" % (stem, name), words, 32)

    def finish(self):
        self.close_expect()
        self.emit("end")
        self.write_lists()
        model = self.model
        self.summary["prompt_words"] = len(model.prompt_out)
        self.summary["delayed_words"] = len(model.delayed_out)
        self.summary["expect_lists"] = len(self.expects)
        self.summary["opener_queue_peak"] = model.max_queue
        self.summary["counters"] = {fd.counter_name(k): model.counters[k]
                                    for k in fd.mapped_counters(self.inputs)
                                    if model.counters[k]}
        self.write_script(self.summary)
