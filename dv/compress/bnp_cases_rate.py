#!/usr/bin/env python3
"""Full-size rate cases: two batches of two jobs on one layer, short jobs then long ones."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bnp_compress import INT4, Case, fc, gru, lstm, plstm, random_bits  # noqa: E402

# Layer and the frames of each job of batch 0 and batch 1. The rate tests take the
# difference of the two batches, so the frame counts are part of the measurement.
RATE_CASES = {
    "rate_ref_int8": (plstm(512, 1024, 512, 128, 128, 256), 1, 4),
    "rate_ref_int4": (plstm(512, 1024, 512, 128, 128, 256, INT4, INT4), 1, 4),
    "rate_lstm_dense": (lstm(512, 512, 512, 512, INT4), 1, 3),
    "rate_gru": (gru(512, 512, 32, 32), 2, 10),
    "rate_fc": (fc(512, 1024, 16), 2, 18),
}

# A case of RATE_CASES with every buffer, rings and descriptors included, the given number
# of bytes past a 4 KB boundary in place of on one
PLACED_CASES = {
    "rate_ref_int8_offset": ("rate_ref_int8", 704),
    "rate_gru_offset": ("rate_gru", 960),
}


def rate_case(name, seed, page_offset=None):
    spec, short_frames, long_frames = RATE_CASES[name]
    case = Case("full", seed)
    case.tenant(0, jobs_max=4, page_offset=page_offset)
    model_ptr, layers = case.model(0, [spec], align=4096)
    group = 0
    for batch, frames in enumerate((short_frames, long_frames)):
        for _ in range(2):
            regions = case.regions(0, layers, frames, align=4096)
            case.job(0, model_ptr, regions, frames, group=group, batch=batch, reset=random_bits(case.rng, 64))
            group += 1
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", choices=sorted(RATE_CASES) + sorted(PLACED_CASES))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=91)
    parser.add_argument("--page-offset", type=int, metavar="BYTES",
                        help="place a case of RATE_CASES this many bytes past a 4 KB boundary")
    parser.add_argument("--name", dest="file_name", metavar="NAME", help="name of the case files, by default the case's")
    args = parser.parse_args()
    base, page_offset = PLACED_CASES.get(args.name, (args.name, None))
    if args.page_offset is not None:
        if args.name not in RATE_CASES:
            parser.error(f"{args.name} has its own placement")
        if args.page_offset % 64 != 0 or not 0 <= args.page_offset < 4096:
            parser.error("--page-offset must be a multiple of 64 below 4096")
        page_offset = args.page_offset
    rate_case(base, args.seed, page_offset).save(args.out, args.file_name or args.name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
