# =============================================================================
# gen_case.py : write a sorter case's script and data files
# =============================================================================
import sys

from ..script import case_main
from .cases import generate


def describe(summary):
    return ("%s: %d words fed, %d prompt words, %d delayed words"
            % (summary["name"], summary["words_fed"], summary["prompt_words"],
               summary["delayed_words"]))


def main(argv):
    return case_main(argv, "ao_model.sorter.gen_case", generate, describe)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
