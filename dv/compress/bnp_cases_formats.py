#!/usr/bin/env python3
"""Directed format and shape cases, the largest matrix and the accuracy stacks."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bnp_compress import (ACT_NONE, ACT_RELU, ACT_SIGMOID, ACT_TANH, FC, GATES, GRU, INT4, INT8, LSTM,  # noqa: E402
                          PLSTM, Case, Matrix, fc, gru, lstm, pick_rq, place_model, plstm, prune_part, quantize,
                          SIZES, random_bits, random_cells, random_columns, region_sizes, widths)


# Directed cases, one job each


def single_job(size, seed, specs, frames, active=None, reset=None, tenant=0):
    case = Case(size, seed)
    case.tenant(tenant)
    model_ptr, layers = case.model(tenant, specs)
    regions = case.regions(tenant, layers, frames)
    if reset is None:
        reset = random_bits(case.rng, case.streams)
    case.job(tenant, model_ptr, regions, frames, group=3, active=active, reset=reset)
    return case


def formats_cases(size="pnr"):
    """Named builders of the small directed cases, in run order."""
    n, streams, max_cols = SIZES[size]
    cases = {}

    # INT4 in gates and projection, alone and mixed, with group counts that leave part of a beat
    cases["int4_gates_proj"] = lambda: single_job(size, 501, [
        plstm(4 * n, 8 * n, 4 * n, 2 * n, 3 * n, 5 * n, INT4, INT4),
        plstm(4 * n, 6 * n, 3 * n, 3 * n, 2 * n, 4 * n, INT4, INT8),
        plstm(3 * n, 5 * n, 2 * n, n, 2 * n, 3 * n, INT8, INT4)], 4)

    # GRU in both formats
    cases["gru_int8"] = lambda: single_job(size, 502, [gru(4 * n, 8 * n, 2 * n, 5 * n, INT8),
                                                     gru(8 * n, 4 * n, 3 * n, 2 * n, INT8)], 5)
    cases["gru_int4"] = lambda: single_job(size, 503, [gru(4 * n, 8 * n, 3 * n, 4 * n, INT4),
                                                     gru(8 * n, 4 * n, 5 * n, 3 * n, INT4)], 5)

    # GRU rows of two and four groups, where an n row can wait on its r row
    cases["gru_two_groups"] = lambda: single_job(size, 504, [gru(8 * n, 16 * n, n, n)], 16)
    cases["gru_four_groups"] = lambda: single_job(size, 505, [gru(8 * n, 16 * n, 2 * n, 2 * n)], 16)
    cases["gru_four_groups_int4"] = lambda: single_job(size, 506, [gru(8 * n, 16 * n, 3 * n, n, INT4)], 16)
    cases["gru_eight_groups"] = lambda: single_job(size, 516, [gru(8 * n, 16 * n, 4 * n, 4 * n)], 16)

    # FC layers with every activation, INT8 then INT4
    for fmt, suffix, seed in ((INT8, "", 507), (INT4, "_int4", 508)):
        cases["fc_activations" + suffix] = (lambda fmt=fmt, seed=seed: single_job(size, seed, [
            fc(4 * n, 6 * n, 2 * n, ACT_NONE, fmt), fc(6 * n, 8 * n, 3 * n, ACT_RELU, fmt),
            fc(8 * n, 5 * n, 8 * n, ACT_SIGMOID, fmt), fc(5 * n, 4 * n, 5 * n, ACT_TANH, fmt)], 3))

    # Dense matrices, K = I + R, and a dense layer as wide as the build allows
    cases["dense"] = lambda: single_job(size, 509, [
        lstm(4 * n, 8 * n, 4 * n, 8 * n), plstm(8 * n, 8 * n, 6 * n, 8 * n, 6 * n, 8 * n),
        gru(6 * n, 6 * n, 6 * n, 6 * n, INT4), fc(6 * n, 4 * n, 6 * n, ACT_TANH)], 3)
    half = max_cols // 2
    cases["dense_widest"] = lambda: single_job(size, 510, [lstm(half, half, half, half)], 2)
    if size == "pnr":
        cases["fc_4096_rows"] = lambda: single_job(size, 515, [fc(max_cols, 4096, max_cols, ACT_TANH)], 1)

    # One active stream, first and last
    model = [lstm(4 * n, 6 * n, 2 * n, 3 * n), plstm(6 * n, 8 * n, 4 * n, 3 * n, 2 * n, 4 * n),
             fc(4 * n, 2 * n, 2 * n, ACT_RELU)]
    cases["one_stream_first"] = lambda: single_job(size, 511, model, 3, active=1)
    cases["one_stream_last"] = lambda: single_job(size, 512, model, 3, active=1 << (streams - 1))

    # One frame and 64 frames
    cases["one_frame"] = lambda: single_job(size, 513, model, 1)
    cases["frames_64"] = lambda: single_job(size, 514, [lstm(2 * n, 4 * n, n, 2 * n),
                                                      gru(4 * n, 2 * n, 2 * n, n, INT4),
                                                      fc(2 * n, 2 * n, n, ACT_SIGMOID)], 64)
    return cases


def largest_case():
    """Dense projected LSTM whose gate matrix is 4,096 rows by 1,024 columns, at full size."""
    case = Case("full", 520)
    columns = case.max_cols
    case.tenant(0)
    model_ptr, layers = case.model(0, [plstm(columns // 2, columns, columns // 2, columns // 2, columns // 2,
                                             columns // 4)])
    regions = case.regions(0, layers, 1)
    case.job(0, model_ptr, regions, 1, group=0, reset=random_bits(case.rng, case.streams))
    return case


# Accuracy stacks with realistic scales

X_SCALE = 1.0 / 32.0
H_SCALE = 1.0 / 128.0
ACCURACY_SHAPES = {
    # features, cells, projected-LSTM cells, projection
    "pnr": (40, 64, 128, 64),
    "full": (80, 128, 256, 128),
}


def sparse_matrix(rng, rows, parts, fmt, lanes, gate_count):
    """Pruned matrix from parts of (width, K, target rms of a row sum per unit operand rms)."""
    columns = []
    values = []
    scales = np.zeros((gate_count, len(parts)))
    base = 0
    for part, (width, k, gain) in enumerate(parts):
        dense = rng.normal(0.0, 1.0, size=(rows, width))
        part_columns, part_values = prune_part(dense, base, k, lanes, rng)
        part_values = part_values * gain / np.sqrt(np.mean(part_values ** 2) * k)
        quantized = np.zeros(part_values.shape, dtype=np.int64)
        for gate in range(gate_count):
            quantized[gate::gate_count], scales[gate, part] = quantize(part_values[gate::gate_count], fmt)
        columns.append(part_columns)
        values.append(quantized)
        base += width
    return Matrix(np.concatenate(columns, axis=1), np.concatenate(values, axis=1), fmt, parts[0][1]), scales


def accuracy_layer(rng, lanes, spec, in_scale):
    """One layer with trained-model statistics; returns the layer and its float description."""
    kind, width_in, cells, proj, kx, kh, kp, out_scale, fc_act, gain_x, gain_h = spec
    recurrent = widths(kind, cells, proj)[0]
    gate_count = GATES[kind]
    rows = gate_count * cells
    rec_scale = out_scale
    parts = [(width_in, kx, gain_x)] + ([(recurrent, kh, gain_h)] if recurrent else [])
    gate, scales = sparse_matrix(rng, rows, parts, INT8, lanes, gate_count)

    # Biases: forget gates lean open, GRU update gates lean towards keeping h
    float_bias_x = rng.normal(0.0, 0.25, size=rows)
    float_bias_h = rng.normal(0.0, 0.05, size=rows) if recurrent else np.zeros(rows)
    if kind in (LSTM, PLSTM):
        float_bias_x[1::4] += 1.0
    if kind == GRU:
        float_bias_x[1::3] += 0.5
    gate_of_row = np.arange(rows) % gate_count
    unit_x = scales[gate_of_row, 0] * in_scale
    bias_x = np.rint(float_bias_x / unit_x).astype(np.int64)
    if recurrent:
        unit_h = scales[gate_of_row, 1] * rec_scale
        bias_h = np.rint(float_bias_h / unit_h).astype(np.int64)
    else:
        bias_h = np.zeros(rows, dtype=np.int64)

    gate_rq = [(0, 0)] * 8
    layer = {"type": kind, "gate_fmt": INT8, "proj_fmt": INT8, "fc_act": fc_act, "I": width_in, "H": cells,
             "P": proj, "kx": kx, "kh": kh, "kp": kp, "gate": gate, "gate_bias": (bias_x, bias_h),
             "proj": None, "proj_bias": None, "gate_rq": gate_rq, "proj_rq": (0, 0), "out_rq": (0, 0),
             "lanes": lanes}
    info = {"type": kind, "I": width_in, "H": cells, "P": proj, "kx": kx, "kh": kh, "kp": kp, "fc_act": fc_act,
            "in_scale": in_scale, "out_scale": out_scale, "rec_scale": rec_scale,
            "gate_scales": scales.tolist()}

    if kind == FC:
        if fc_act in (ACT_SIGMOID, ACT_TANH):
            gate_rq[0] = pick_rq(scales[0, 0] * in_scale * 4096)
            layer["out_rq"] = pick_rq(1.0 / (16384.0 * out_scale))
        else:
            gate_rq[0] = pick_rq(scales[0, 0] * in_scale / out_scale)
        return layer, info

    for index in range(gate_count):
        gate_rq[2 * index] = pick_rq(scales[index, 0] * in_scale * 4096)
        gate_rq[2 * index + 1] = pick_rq(scales[index, 1] * rec_scale * 4096)
    cell_scale = H_SCALE
    if kind == GRU:
        layer["out_rq"] = pick_rq(1.0 / (2048.0 * cell_scale))
    else:
        layer["out_rq"] = pick_rq(1.0 / (16384.0 * cell_scale))
    info["cell_scale"] = cell_scale

    if kind == PLSTM:
        matrix, proj_scales = sparse_matrix(rng, proj, [(cells, kp, 1.0)], INT8, lanes, 1)
        unit = proj_scales[0, 0] * cell_scale
        layer["proj"] = matrix
        layer["proj_rq"] = pick_rq(unit / out_scale)
        layer["proj_bias"] = (np.rint(rng.normal(0.0, 0.05, size=proj) / unit).astype(np.int64),
                              np.zeros(proj, dtype=np.int64))
        info["proj_scale"] = float(proj_scales[0, 0])
    return layer, info


def speech_features(rng, frames, streams, width):
    """Normalized features with frame-to-frame correlation, as INT8 at X_SCALE."""
    values = np.zeros((frames, streams, width))
    state = rng.normal(0.0, 1.0, size=(streams, width))
    for frame in range(frames):
        state = 0.9 * state + np.sqrt(1.0 - 0.81) * rng.normal(0.0, 1.0, size=(streams, width))
        values[frame] = state
    return np.clip(np.rint(values / X_SCALE), -128, 127).astype(np.int64)


def accuracy_case(size="pnr", seed=301, split=(64, 36)):
    """An LSTM, projected-LSTM and FC stack on tenant 0 and a three-layer GRU stack on tenant 1."""
    case = Case(size, seed)
    rng = case.rng
    lanes, streams = case.lanes, case.streams
    features, cells, wide, proj = ACCURACY_SHAPES[size]

    # Density 1/4 as in the reference workload, rounded up to whole groups
    def quarter(width):
        return -(-width // (4 * lanes)) * lanes

    stacks = {
        "lstm": [(LSTM, features, cells, 0, quarter(features), quarter(cells), 0, H_SCALE, ACT_NONE, 1.0, 1.5),
                 (PLSTM, cells, wide, proj, quarter(cells), quarter(proj), quarter(wide), 1.0 / 64.0, ACT_NONE,
                  2.0, 1.5),
                 (FC, proj, proj // 2, 0, quarter(proj), 0, 0, 1.0 / 32.0, ACT_NONE, 2.0, 0.0)],
        "gru": [(GRU, features, cells, 0, quarter(features), quarter(cells), 0, H_SCALE, ACT_NONE, 1.0, 1.5),
                (GRU, cells, cells, 0, quarter(cells), quarter(cells), 0, H_SCALE, ACT_NONE, 1.5, 1.2),
                (GRU, cells, cells, 0, quarter(cells), quarter(cells), 0, H_SCALE, ACT_NONE, 1.5, 1.2)],
    }
    frames = sum(split)
    inputs = speech_features(rng, frames, streams, features)
    description = {"size": size, "lanes": lanes, "streams": streams, "x_scale": X_SCALE, "stacks": {}}
    for tenant, (name, specs) in enumerate(stacks.items()):
        case.tenant(tenant)
        layers = []
        infos = []
        in_scale = X_SCALE
        for spec in specs:
            layer, info = accuracy_layer(rng, lanes, spec, in_scale)
            layers.append(layer)
            infos.append(info)
            in_scale = info["out_scale"]
        alloc = case.tenants[tenant]["alloc"]
        model_ptr = place_model(case.image, alloc, layers)
        for layer, info in zip(layers, infos):
            for key in ("gate_wptr", "gate_bptr", "proj_wptr", "proj_bptr"):
                info[key] = layer[key]

        # State region once, carried from the first job to the second
        state_bytes = region_sizes(layers, 1)[0]
        state_ptr = alloc.take(state_bytes)
        offset = state_ptr
        for layer in layers:
            recurrent, _, cell_records = widths(layer["type"], layer["H"], layer["P"])
            random_columns(rng, case.image, offset, recurrent)
            random_cells(rng, case.image, offset + 64 * recurrent, cell_records)
            offset += 64 * (recurrent + 2 * cell_records)
        jobs = []
        first = 0
        for index, count in enumerate(split):
            _, scratch, out = region_sizes(layers, count)
            input_ptr = alloc.take(64 * count * features)
            data = np.zeros((count, features, 64), dtype=np.int8)
            data[:, :, :streams] = inputs[first:first + count].transpose(0, 2, 1)
            case.image.write(input_ptr, data.tobytes())
            regions = {"input_ptr": input_ptr, "output_ptr": alloc.take(out), "state_ptr": state_ptr,
                       "scratch_ptr": alloc.take(scratch)}
            reset = (1 << streams) - 1 if index == 0 else 0
            case.job(tenant, model_ptr, regions, count, group=1, reset=reset, batch=index)
            jobs.append({"frames": count, "first": first, **regions})
            first += count
        description["stacks"][name] = {"tenant": tenant, "layers": infos, "jobs": jobs}
    return case, description


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    directed = sub.add_parser("formats", help="write every directed case and the list of names")
    directed.add_argument("--out", required=True)
    directed.add_argument("--size", choices=("pnr", "full"), default="pnr")
    largest = sub.add_parser("largest", help="write the largest-matrix case")
    largest.add_argument("--out", required=True)
    accuracy = sub.add_parser("accuracy", help="write the accuracy stacks and their float description")
    accuracy.add_argument("--out", required=True)
    accuracy.add_argument("--size", choices=("pnr", "full"), default="pnr")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    if args.command == "formats":
        cases = formats_cases(args.size)
        for name, builder in cases.items():
            builder().save(args.out, name)
        with open(os.path.join(args.out, "formats.list"), "w") as handle:
            for name in cases:
                handle.write(f"{name} timed\n" if name.endswith("groups") else f"{name}\n")
    elif args.command == "largest":
        largest_case().save(args.out, "largest")
    else:
        case, description = accuracy_case(args.size)
        case.save(args.out, "accuracy")
        with open(os.path.join(args.out, "accuracy.json"), "w") as handle:
            json.dump(description, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main())
