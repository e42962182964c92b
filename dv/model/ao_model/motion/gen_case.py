# =============================================================================
# gen_case.py : write a motion corrector case's script and data files
# =============================================================================
import sys

from ..script import case_main
from .cases import generate


def describe(summary):
    return ("%s: %d words and %d poses fed, %d words out"
            % (summary["name"], summary["words_fed"], summary["poses_fed"],
               summary["words_out"]))


def main(argv):
    return case_main(argv, "ao_model.motion.gen_case", generate, describe)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
