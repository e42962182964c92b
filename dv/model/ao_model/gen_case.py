# =============================================================================
# gen_case.py : write a case's script and data files
# =============================================================================
import sys

from .case import generate
from .script import case_main


def describe(summary):
    return ("%s: %d words, %d accepted, %d sweeps"
            % (summary["name"], summary["event_words"], summary["accepted"],
               summary["sweeps"]))


def main(argv):
    return case_main(argv, "ao_model.gen_case", generate, describe)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
