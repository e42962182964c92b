# =============================================================================
# script.py : script and file writer shared by the case builders
# =============================================================================
import json
import os
import sys


class ScriptWriter:
    """Lines of a testbench script and the files of its case folder."""

    def __init__(self, outdir, title):
        self.outdir = outdir
        os.makedirs(outdir, exist_ok=True)
        self.lines = [title]

    def emit(self, *tokens):
        self.lines.append(" ".join(str(t) for t in tokens))

    def comment(self, text):
        self.lines.append("# " + text)

    def path(self, name):
        return os.path.join(self.outdir, name)

    def write_hex(self, name, words, digits):
        with open(self.path(name), "w") as handle:
            for word in words:
                handle.write("%0*x\n" % (digits, word))

    def write_script(self, summary, indent=1):
        with open(self.path("script.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(self.path("summary.json"), "w") as handle:
            json.dump(summary, handle, indent=indent, sort_keys=True)
            handle.write("\n")


class RegisterScript(ScriptWriter):
    """Register accesses of the companion blocks. A subclass sets FIELDS to
    the block's field module and provides model and write()."""

    FIELDS = None

    def address(self, reg):
        return self.FIELDS.REG[reg] if isinstance(reg, str) else reg

    def read(self, reg, mask=0xFFFFFFFF):
        addr = self.address(reg)
        resp, value = self.model.read(addr)
        self.emit("read", "%03x" % addr, "%08x" % (value & mask), "%08x" % mask, resp)
        return value

    def configure(self, regs):
        for name, value in regs.items():
            self.write(name, value, expect=self.FIELDS.OKAY)

    def read_counter(self, k):
        base = self.FIELDS.COUNTER_BASE + 8 * k
        self.read(base)
        self.read(base + 4)

    def wait_cycles(self, cycles):
        self.emit("wait_cycles", int(cycles))

    def run(self):
        self.write("CTRL", self.FIELDS.CTRL_RUN, expect=self.FIELDS.OKAY)

    def stop(self):
        self.write("CTRL", 0, expect=self.FIELDS.OKAY)


def case_main(argv, module, generate, describe):
    """Command line of a case writer: CASE.json OUTDIR [--seed N]."""
    args = argv[1:]
    seed = None
    if len(args) == 4 and args[2] == "--seed" and args[3].isdigit():
        seed = int(args[3])
        args = args[:2]
    if len(args) != 2:
        sys.stderr.write("usage: python3 -m %s CASE.json OUTDIR [--seed N]\n" % module)
        return 2
    with open(args[0]) as handle:
        desc = json.load(handle)
    if seed is not None:
        desc["seed"] = seed
    session = generate(desc, args[1])
    print(describe(session.summary))
    return 0
