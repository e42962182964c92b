# =============================================================================
# gen_case.py : write a case's script and data files
# =============================================================================
import json
import sys

from .case import generate


def main(argv):
    if len(argv) != 3:
        sys.stderr.write("usage: python3 -m ao_model.gen_case CASE.json OUTDIR\n")
        return 2
    with open(argv[1]) as handle:
        desc = json.load(handle)
    session = generate(desc, argv[2])
    summary = session.summary
    print("%s: %d words, %d accepted, %d sweeps"
          % (summary["name"], summary["event_words"], summary["accepted"],
             summary["sweeps"]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
