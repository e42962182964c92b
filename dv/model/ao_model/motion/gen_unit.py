# =============================================================================
# gen_unit.py : write a motion unit bench case
# =============================================================================
import json
import sys

from .unit_cases import generate


def main(argv):
    args = argv[1:]
    seed = None
    if len(args) == 4 and args[2] == "--seed" and args[3].isdigit():
        seed = int(args[3])
        args = args[:2]
    if len(args) != 2:
        sys.stderr.write("usage: python3 -m ao_model.motion.gen_unit CASE.json "
                         "OUTDIR [--seed N]\n")
        return 2
    with open(args[0]) as handle:
        desc = json.load(handle)
    if seed is not None:
        desc["seed"] = seed
    summary = generate(desc, args[1])
    print("%s: %d words, %s unit" % (summary["name"], summary["words"], summary["unit"]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
