# =============================================================================
# ratio_check.py : ratio unit inputs against the model and float64
# =============================================================================
import argparse
import collections
import json
import sys

LIMIT = 2.0 ** -10


class RatioError(Exception):
    pass


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def read_expected(path):
    """Segments of (kind, entries) written by the case writer."""
    segments = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "segment":
                segments.append((fields[1], []))
                continue
            if not segments or len(fields) != 7:
                raise RatioError("%s:%d is not a ratio record" % (path, number))
            key = tuple(int(f, 16) for f in fields[:4])
            segments[-1][1].append((key, int(fields[4]), int(fields[5], 16),
                                    float(fields[6])))
    return segments


def read_observed(path):
    """Segments of (fsum, mult, add, len) cut at every reset line."""
    segments = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields == ["reset"]:
                segments.append([])
                continue
            if len(fields) != 4:
                raise RatioError("%s:%d is not a monitor line" % (path, number))
            if not segments:
                raise RatioError("%s:%d: event before the first reset"
                                 % (path, number))
            segments[-1].append(tuple(int(f, 16) for f in fields))
    return segments


# -----------------------------------------------------------------------------
# Compare
# -----------------------------------------------------------------------------
def fixed_forward(key, img_frac):
    fsum, _, _, length = key
    return length / 2.0 ** 16 * fsum / 2.0 ** (24 + img_frac)


def compare(expected, observed):
    """Return the figures, or raise RatioError on the first mismatch."""
    if len(expected) != len(observed):
        raise RatioError("%d resets expected, %d seen by the monitor"
                         % (len(expected), len(observed)))
    figures = dict(events=0, compared=0, worst=0.0, over=0, below_floor=0,
                   unchecked=0)
    for index, ((kind, entries), seen) in enumerate(zip(expected, observed)):
        pending = collections.defaultdict(list)
        for key, img_frac, floor, forward in entries:
            pending[key].append((img_frac, floor, forward))
        for key in seen:
            if not pending.get(key):
                raise RatioError(
                    "segment %d: event fsum %x mult %x add %x len %x is not "
                    "in the model" % ((index,) + key))
            img_frac, floor, forward = pending[key].pop()
            figures["events"] += 1
            if forward != forward:
                figures["unchecked"] += 1
                continue
            mult = key[1] / 2.0 ** 20
            if mult * forward <= floor / 2.0 ** 20:
                figures["below_floor"] += 1
                continue
            error = abs(fixed_forward(key, img_frac) - forward) / forward
            figures["compared"] += 1
            figures["worst"] = max(figures["worst"], error)
            figures["over"] += int(error > LIMIT)
        missing = sum(len(left) for left in pending.values())
        if kind == "exact" and missing:
            raise RatioError("segment %d: %d events of the model never "
                             "reached the ratio unit" % (index, missing))
    if figures["over"]:
        raise RatioError("%d forward sums beyond 2^-10 of float64, worst %.3g"
                         % (figures["over"], figures["worst"]))
    return figures


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("expected")
    parser.add_argument("observed")
    args = parser.parse_args(argv)
    try:
        figures = compare(read_expected(args.expected),
                          read_observed(args.observed))
    except (OSError, RatioError) as error:
        print("RATIO CHECK FAILED: %s" % error)
        return 1
    print("RATIO CHECK PASSED: %s" % json.dumps(figures, sort_keys=True))
    return 0


if __name__ == "__main__":
    sys.exit(main())
