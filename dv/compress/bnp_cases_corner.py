#!/usr/bin/env python3
"""Corner cases of the requirements for the pnr build, written with the compressor's cases."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bnp_compress as bc  # noqa: E402

WINDOW_EDGE = 1
SLVERR_SUBJECT = 2
RESET_SUBJECT = 4
CARRY = 5
RESET_NEIGHBOUR = 8
SLVERR_NEIGHBOUR = 9
SATURATION = 12
ZERO_WEIGHT = 13
KEEPER = 14

CARRY_RESET_MASK = 0x5A


def small():
    """pnr LSTM layer of 64 rows x 8 groups, 32 rows on each engine: 256 array cycles per step."""
    return bc.lstm(16, 16, 16, 16)


def job_regions(case, tenant, layers, frames, state_ptr=None, scratch_ptr=None):
    """Fresh input and output, and the given or fresh state and scratch."""
    regions = case.regions(tenant, layers, frames)
    if state_ptr is not None:
        regions["state_ptr"] = state_ptr
    if scratch_ptr is not None:
        regions["scratch_ptr"] = scratch_ptr
    return regions


# Window ending on a burst's last byte


def window_edge(case):
    """Gate weights of 64 beats end on the window limit; a copy one beat up crosses it."""
    info = case.tenant(WINDOW_EDGE)
    model_pass, layers_pass = case.model(WINDOW_EDGE, [small()])
    model_deny, layers_deny = case.model(WINDOW_EDGE, [small()])
    for slot, model_ptr, layers in ((0, model_pass, layers_pass), (1, model_deny, layers_deny),
                                    (2, model_pass, layers_pass)):
        case.job(WINDOW_EDGE, model_ptr, case.regions(WINDOW_EDGE, layers, 2), 2, group=slot,
                 reset=bc.random_bits(case.rng, case.streams))

    # The weights move last, so the window can end on them
    rows = layers_pass[0]["H"] * bc.GATES[layers_pass[0]["type"]]
    groups = rows * (layers_pass[0]["kx"] + layers_pass[0]["kh"]) // case.lanes
    length = 64 * -(-groups // (512 // (16 * case.lanes)))
    data = case.image.read(layers_pass[0]["gate_wptr"], length)
    edge = info["alloc"].take(length, 4096)
    case.image.write(edge, data)
    bc.relocate_gate_weights(case, model_pass, layers_pass, 0, edge)
    bc.relocate_gate_weights(case, model_deny, layers_deny, 0, edge + 64)
    info["limit"] = edge + length - 1


# Tenant reset with writes held


def reset_writes(case):
    case.tenant(RESET_SUBJECT)
    model_ptr, layers = case.model(RESET_SUBJECT, [bc.step_1k()])
    bc.job_set(case, RESET_SUBJECT, model_ptr, layers, 2, 8)
    case.tenant(RESET_NEIGHBOUR)
    model_ptr, layers = case.model(RESET_NEIGHBOUR, [small()])
    bc.job_set(case, RESET_NEIGHBOUR, model_ptr, layers, 4, 4)


# SLVERR in the middle of a weight row


def slverr_mid_row(case):
    """Two-layer job whose second layer has rows of 12 groups, so a beat can cut a row."""
    case.tenant(SLVERR_SUBJECT)
    model_ptr, layers = case.model(SLVERR_SUBJECT, [small(), bc.lstm(16, 32, 16, 32)])
    bc.job_set(case, SLVERR_SUBJECT, model_ptr, layers, 1, 4, first_group=0)
    model_ptr, layers = case.model(SLVERR_SUBJECT, [small()])
    bc.job_set(case, SLVERR_SUBJECT, model_ptr, layers, 1, 6, first_group=1)
    case.tenant(SLVERR_NEIGHBOUR)
    model_ptr, layers = case.model(SLVERR_NEIGHBOUR, [small()])
    bc.job_set(case, SLVERR_NEIGHBOUR, model_ptr, layers, 4, 4)


# State carried across doorbells


def state_carry(case):
    """Three jobs on one stream group and state region; the third resets some streams."""
    case.tenant(CARRY)
    model_ptr, layers = case.model(CARRY, [small()])
    first = job_regions(case, CARRY, layers, 3)
    case.job(CARRY, model_ptr, first, 3, group=3, reset=0)
    second = job_regions(case, CARRY, layers, 2, first["state_ptr"], first["scratch_ptr"])
    case.job(CARRY, model_ptr, second, 2, group=3, reset=0)
    third = job_regions(case, CARRY, layers, 2, first["state_ptr"], first["scratch_ptr"])
    case.job(CARRY, model_ptr, third, 2, group=3, reset=CARRY_RESET_MASK)


# Cell state driven past both rails


def saturation(case):
    """i and f near one, g near +1 on even cells and -1 on odd ones, c starting near the rails."""
    info = case.tenant(SATURATION)
    layer, _ = bc.make_layer(case.rng, case.lanes, small(), bc.X_SCALE)
    layer["lanes"] = case.lanes
    bias_x, bias_h = layer["gate_bias"]
    bias_x = np.array(bias_x, dtype=np.int64)
    targets = {0: 7.0, 1: 7.5, 3: 1.0}
    for row in range(len(bias_x)):
        gate, cell = row % 4, row // 4
        mult, shift = layer["gate_rq"][2 * gate]
        unit = mult / float(1 << shift) / 4096.0
        target = targets.get(gate, 6.0 if cell % 2 == 0 else -6.0)
        bias_x[row] = int(np.clip(round(target / unit), -2 ** 31, 2 ** 31 - 1))
    layer["gate_bias"] = (bias_x, bias_h)
    model_ptr = bc.place_model(case.image, info["alloc"], [layer])
    regions = case.regions(SATURATION, [layer], 3)
    cells = np.zeros((16, 64), dtype=np.int64)
    for cell in range(12):
        sign = 1 if cell % 2 == 0 else -1
        cells[cell, :case.streams] = sign * (32767 - 1200 * np.arange(case.streams))
    case.image.write(regions["state_ptr"] + 64 * 16, cells.astype("<i2").tobytes())
    case.job(SATURATION, model_ptr, regions, 3, group=0, reset=0)


def count_cell_saturation(case):
    """Cell values past each rail before saturation, from the integer model."""
    counts = {"high": 0, "low": 0}
    original = bc.sat

    def counting(values, low, high):
        if low == -32768 and high == 32767:
            seen = np.asarray(values)[..., :case.streams]
            counts["high"] += int((seen > high).sum())
            counts["low"] += int((seen < low).sum())
        return original(values, low, high)

    image = case.image.copy()
    bc.sat = counting
    try:
        for entry in case.jobs:
            if entry["tenant"] == SATURATION:
                bc.run_job(image, entry["desc"], case.lanes, case.streams, case.max_cols)
    finally:
        bc.sat = original
    return counts


# A weight set to zero in mid-run


def weight_zero(case):
    case.tenant(ZERO_WEIGHT)
    model_ptr, layers = case.model(ZERO_WEIGHT, [small()])
    bc.job_set(case, ZERO_WEIGHT, model_ptr, layers, 2, 30)
    case.tenant(KEEPER)
    model_ptr, layers = case.model(KEEPER, [small()])
    bc.job_set(case, KEEPER, model_ptr, layers, 2, 60)


def case_corner(seed=91):
    case = bc.Case("pnr", seed)
    window_edge(case)
    reset_writes(case)
    slverr_mid_row(case)
    state_carry(case)
    saturation(case)
    weight_zero(case)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = case_corner()
    counts = count_cell_saturation(case)
    print(f"cell_saturation: {counts['high']} cell values above 32767 and {counts['low']} below -32768 "
          "before saturation")
    if counts["high"] == 0 or counts["low"] == 0:
        print("cell_saturation: the case does not reach both rails", file=sys.stderr)
        return 1
    case.save(args.out, "corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
