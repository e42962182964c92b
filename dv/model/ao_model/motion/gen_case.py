# =============================================================================
# gen_case.py : write a motion corrector case's script and data files
# =============================================================================
import json
import sys

from .cases import generate


def main(argv):
    args = argv[1:]
    seed = None
    if len(args) == 4 and args[2] == "--seed" and args[3].isdigit():
        seed = int(args[3])
        args = args[:2]
    if len(args) != 2:
        sys.stderr.write("usage: python3 -m ao_model.motion.gen_case CASE.json "
                         "OUTDIR [--seed N]\n")
        return 2
    with open(args[0]) as handle:
        desc = json.load(handle)
    if seed is not None:
        desc["seed"] = seed
    session = generate(desc, args[1])
    summary = session.summary
    print("%s: %d words and %d poses fed, %d words out"
          % (summary["name"], summary["words_fed"], summary["poses_fed"],
             summary["words_out"]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
