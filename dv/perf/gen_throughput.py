#!/usr/bin/env python3
# =============================================================================
# gen_throughput.py : write the throughput case from the reference model
# =============================================================================
import argparse
import json
import os
import sys

from ao_model import case


def main(argv):
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--reduced", action="store_true",
                        help="apply the descriptor's reduced settings")
    args = parser.parse_args(argv[1:])
    with open(args.case) as handle:
        desc = json.load(handle)
    reduced = desc.pop("reduced", {})
    if args.reduced:
        desc.update(reduced)
        desc["name"] += "_" + desc["size"]
    os.makedirs(args.outdir, exist_ok=True)
    summary = case.generate(desc, args.outdir).summary
    with open(os.path.join(args.outdir, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=2, sort_keys=True)
        handle.write("\n")
    print("%s: %d events, %d steps, %d image reads, %d increments"
          % (summary["name"], summary["accepted"], summary["steps"],
             summary["image_reads"], summary["acc_increments"]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
