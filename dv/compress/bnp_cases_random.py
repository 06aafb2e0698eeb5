#!/usr/bin/env python3
"""Seeded random job mixes for the random_jobs test, with faults on one tenant."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bnp_compress as bc  # noqa: E402

KINDS = (bc.LSTM, bc.PLSTM, bc.GRU, bc.FC)
WEIGHTS = (1, 2, 3, 4, 6, 8)
SLVERR_STATUS = bc.ST_BUS


def pick_frames(rng, size):
    """Mostly short jobs, with a tail up to 64 frames."""
    draw = rng.random()
    if draw < 0.15:
        return 1
    if draw < 0.75:
        return int(rng.integers(2, 9))
    if size == "full":
        return int(rng.integers(9, 17))
    return int(rng.integers(9, 65))


def pick_mask(rng, streams):
    draw = rng.random()
    if draw < 0.15:
        return 1 << int(rng.integers(0, streams))
    if draw < 0.3:
        return (1 << streams) - 1
    return bc.random_bits(rng, streams) or 1


def random_specs(case, rng):
    """A model of one to three layers over every layer type and format."""
    lanes, max_cols = case.lanes, case.max_cols
    width_in = lanes * int(rng.integers(1, 5))
    specs = []
    for _ in range(int(rng.integers(1, 4))):
        kind = int(rng.choice(KINDS))
        spec = bc.random_spec(rng, lanes, max_cols, width_in, kind, int(rng.integers(0, 2)),
                              int(rng.integers(0, 2)))
        specs.append(spec)
        width_in = bc.widths(kind, spec["H"], spec.get("P", 0))[1]
        if width_in + lanes > max_cols:
            break
    return specs


def job_record(image, desc, case):
    """Completion record of a job that fails before any step, from the compressor's model."""
    return bc.run_job(image.copy(), desc, case.lanes, case.streams, case.max_cols)


def descriptor_fault(case, rng, tenant, layers, model_ptr):
    """Job overrides and model patches that make one field invalid."""
    lanes, streams = case.lanes, case.streams
    choices = ["frames", "active", "model_ptr", "input_ptr", "output_ptr", "state_ptr", "scratch_ptr",
               "magic", "layers", "type", "cells", "k_x", "gate_wptr", "shift"]
    if streams < 64:
        choices.append("reset")
    choice = str(rng.choice(choices))
    overrides = {}
    patches = []
    layer = int(rng.integers(0, len(layers)))
    base = model_ptr + 64 + 128 * layer
    if choice == "frames":
        overrides["frames"] = int(rng.choice([0, 65, 255]))
    elif choice == "active":
        overrides["active"] = 0 if streams == 64 or rng.random() < 0.5 else 1 << int(rng.integers(streams, 64))
    elif choice == "reset":
        overrides["reset"] = 1 << int(rng.integers(streams, 64))
    elif choice.endswith("_ptr"):
        overrides[choice] = ("ptr", int(rng.choice([8, 32, 1 << 40])))
    elif choice == "magic":
        patches.append((model_ptr, bytes([0x41])))
    elif choice == "layers":
        patches.append((model_ptr + 8, bytes([int(rng.choice([0, 9, 200]))])))
    elif choice == "type":
        raw = case.image.read(base, 1)[0]
        patches.append((base, bytes([raw | (4 << int(rng.integers(0, 2)))])))
    elif choice == "cells":
        patches.append((base + 4, bytes([0, 0])))
    elif choice == "k_x":
        value = layers[layer]["I"] + lanes
        patches.append((base + 8, value.to_bytes(2, "little")))
    elif choice == "gate_wptr":
        raw = case.image.read(base + 16, 1)[0]
        patches.append((base + 16, bytes([raw | 8])))
    else:
        patches.append((base + 48 + 2, bytes([int(rng.integers(48, 64))])))
    return overrides, patches


def format_fault(case, rng, specs):
    """Planted row fault in one layer's gate or projection matrix."""
    lanes = case.lanes
    layer = int(rng.integers(0, len(specs)))
    spec = specs[layer]
    use_proj = spec["type"] == bc.PLSTM and rng.random() < 0.3
    if use_proj:
        per_row = spec["kp"] // lanes
        rows = spec["P"]
        input_groups = per_row
        first_outside = spec["H"] // lanes
    else:
        per_row = (spec["kx"] + spec["kh"]) // lanes
        rows = spec["H"] * bc.GATES[spec["type"]]
        input_groups = spec["kx"] // lanes
        recurrent = bc.widths(spec["type"], spec["H"], spec.get("P", 0))[0]
        first_outside = (spec["I"] + recurrent) // lanes
    group = int(rng.integers(0, rows * per_row))
    kind = int(rng.integers(0, 3))
    # A recurrent-part entry at offset 0 falls in the input columns; an input-part entry past
    # the last column needs an offset that fits in six bits
    if kind == 2 and group % per_row >= input_groups:
        return {("proj" if use_proj else "gate", layer): {"column_errors": [(group, 0)]}}
    if kind == 2 and first_outside <= 63:
        return {("proj" if use_proj else "gate", layer): {"column_errors": [(group, first_outside)]}}
    if kind == 1:
        plant = {"reserved_errors": [(group, int(rng.integers(0, lanes)))]}
    else:
        plant = {"eor_errors": [group]}
    return {("proj" if use_proj else "gate", layer): plant}


def slverr_span(case, rng, layers):
    """One beat of a weight or bias array; returns the range and the layer that reads it."""
    lanes = case.lanes
    layer = int(rng.integers(0, len(layers)))
    entry = layers[layer]
    rows = entry["H"] * bc.GATES[entry["type"]]
    arrays = [("gate_wptr", rows, entry["kx"] + entry["kh"], entry["gate_fmt"]), ("gate_bptr", rows, 0, 0)]
    if entry["type"] == bc.PLSTM:
        arrays += [("proj_wptr", entry["P"], entry["kp"], entry["proj_fmt"]), ("proj_bptr", entry["P"], 0, 0)]
    name, count, k, fmt = arrays[int(rng.integers(0, len(arrays)))]
    if name.endswith("bptr"):
        beats = -(-count // 8)
    else:
        per_beat = 512 // (16 * lanes) if fmt == bc.INT8 else 480 // (10 * lanes)
        beats = -(-(count * k // lanes) // per_beat)
    first = entry[name] + 64 * int(rng.integers(0, beats))
    return (first, first + 64), layer


def build(seed, size):
    case = bc.Case(size, seed)
    rng = case.rng
    plan = []
    expects = []
    skips = []
    errors = []

    count = int(rng.integers(1, 5))
    tenants = sorted(int(t) for t in rng.choice(16, size=count, replace=False))
    weights = rng.choice(WEIGHTS, size=count, replace=False)
    faulty = -1
    if count >= 2 and rng.random() < 0.5:
        faulty = tenants[int(rng.integers(0, count))]
    batches = int(rng.integers(1, 3))
    latency_max = int(rng.choice([8, 64, 300]))
    plan.append(f"seed {seed}")
    plan.append(f"memory 1 {latency_max} {int(rng.choice([0, 10, 30, 50]))}")
    plan.append(f"faulty {faulty}")

    for tenant, weight in zip(tenants, weights):
        jobs = int(rng.integers(1, 5))
        kinds = ["clean"] * jobs
        if tenant == faulty:
            kinds += [str(rng.choice(["descriptor", "format", "slverr"])) for _ in range(int(rng.integers(1, 4)))]
        # A doorbell covers a tenant's jobs up to the last of its batch, so batches follow slot order
        order = sorted((int(rng.integers(0, batches)), index) for index in range(len(kinds)))
        case.tenant(tenant, jobs_max=len(kinds))
        plan.append(f"weight {tenant} {int(weight)}")
        group = int(rng.integers(0, 100))
        models = []
        for _ in range(int(rng.integers(1, 3))):
            specs = random_specs(case, rng)
            models.append(case.model(tenant, specs, wild=bool(rng.random() < 0.25)))
        chains = {}

        for batch, index in order:
            kind = kinds[index]
            frames = pick_frames(rng, size)
            if kind == "clean":
                choice = int(rng.integers(0, len(models)))
                model_ptr, layers = models[choice]
                regions = case.regions(tenant, layers, frames)
                chain = chains.get(choice)
                if chain is not None and rng.random() < 0.5:
                    regions["state_ptr"] = chain["state_ptr"]
                    job_group = chain["group"]
                    reset = bc.random_bits(rng, case.streams) if rng.random() < 0.3 else 0
                else:
                    job_group = group
                    group += 1
                    reset = bc.random_bits(rng, case.streams)
                job = case.job(tenant, model_ptr, regions, frames, group=job_group,
                               active=pick_mask(rng, case.streams), reset=reset, batch=batch)
                chains[choice] = {"state_ptr": regions["state_ptr"], "group": job_group}
                expects.append(f"expect {job['job_id']:x} 0 0 0 0")
                continue

            # Faulty jobs run on groups and models of their own
            specs = random_specs(case, rng)
            if kind == "format":
                model_ptr, layers = case.model(tenant, specs, faults=format_fault(case, rng, specs))
            else:
                model_ptr, layers = case.model(tenant, specs)
            regions = case.regions(tenant, layers, frames)
            overrides = {}
            if kind == "descriptor":
                overrides, patches = descriptor_fault(case, rng, tenant, layers, model_ptr)
                for addr, data in patches:
                    case.image.write(addr, data)
                for name, value in list(overrides.items()):
                    if isinstance(value, tuple):
                        base = model_ptr if name == "model_ptr" else regions[name]
                        overrides[name] = base + value[1]
            job = case.job(tenant, model_ptr, regions, frames, group=group, active=pick_mask(rng, case.streams),
                           reset=bc.random_bits(rng, case.streams), batch=batch, overrides=overrides)
            group += 1
            if kind == "slverr":
                span, layer = slverr_span(case, rng, layers)
                errors.append(f"error {job['job_id']:x} {span[0]:x} {span[1]:x}")
                record = {"job_id": job["job_id"], "status": SLVERR_STATUS, "field": 0, "layer": layer, "frame": 0}
            else:
                record = job_record(case.image, case.jobs[-1]["desc"], case)
                if record["status"] == bc.ST_OK:
                    raise RuntimeError(f"planted {kind} fault of job {job['job_id']:x} is not a fault")
            if kind != "descriptor":
                state, scratch, out = bc.region_sizes(layers, frames)
                for name, length in (("output_ptr", out), ("state_ptr", state), ("scratch_ptr", scratch)):
                    skips.append(f"skip {regions[name]:x} {regions[name] + max(length, 64):x}")
            expects.append(f"expect {record['job_id']:x} {record['status']} {record['field']:x} "
                           f"{record['layer']} {record['frame']}")
    return case, plan + errors + skips, expects


def case_resets(seed=62):
    """Block reset test: tenants 0 and 2 are cut by the two resets, 1 and 3 run after them."""
    case = bc.Case("pnr", seed)
    lanes = case.lanes
    for tenant, jobs in ((0, 2), (1, 1), (2, 2), (3, 1)):
        case.tenant(tenant)
        specs = [bc.plstm(8 * lanes, 16 * lanes, 8 * lanes, 4 * lanes, 4 * lanes, 8 * lanes)]
        model_ptr, layers = case.model(tenant, specs)
        for group in range(jobs):
            regions = case.regions(tenant, layers, 16)
            case.job(tenant, model_ptr, regions, 16, group=group, batch=tenant)
    return case


def case_memory_reset(seed=63):
    """Memory-side reset test: tenants 4 and 9 run long jobs, tenant 12 posts during the reset."""
    case = bc.Case("pnr", seed)
    lanes = case.lanes
    for tenant, specs, frames in ((4, [bc.lstm(8 * lanes, 8 * lanes, 4 * lanes, 4 * lanes)], 64),
                                  (9, [bc.gru(4 * lanes, 8 * lanes, 4 * lanes, 8 * lanes),
                                       bc.fc(8 * lanes, 4 * lanes, 4 * lanes, bc.ACT_TANH)], 64),
                                  (12, [bc.lstm(4 * lanes, 4 * lanes, 4 * lanes, 4 * lanes)], 4)):
        case.tenant(tenant, jobs_max=2)
        model_ptr, layers = case.model(tenant, specs)
        regions = case.regions(tenant, layers, frames)
        case.job(tenant, model_ptr, regions, frames, group=1, reset=bc.random_bits(case.rng, case.streams))
    return case


CASES = {"resets": case_resets, "memory_reset": case_memory_reset}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--case", choices=sorted(CASES), help="a fixed case instead of a random one")
    parser.add_argument("--size", choices=sorted(bc.SIZES), default="pnr")
    parser.add_argument("--out", required=True)
    parser.add_argument("--name", default=None)
    args = parser.parse_args()
    if args.case:
        CASES[args.case]().save(args.out, args.name or args.case)
        return 0
    if args.seed is None:
        parser.error("--seed or --case is required")
    name = args.name or f"random_{args.size}_{args.seed}"
    case, plan, expects = build(args.seed, args.size)
    case.save(args.out, name)
    with open(os.path.join(args.out, f"{name}.jobs"), "a") as handle:
        handle.write("\n".join(expects) + "\n")
    with open(os.path.join(args.out, f"{name}.plan"), "w") as handle:
        handle.write(f"# generated by bnp_cases_random.py (seed {args.seed}, {args.size})\n")
        handle.write("\n".join(plan) + "\n")
    summary = {}
    for entry in case.jobs:
        summary[entry["tenant"]] = summary.get(entry["tenant"], 0) + 1
    print(f"{name}: jobs per tenant {summary}, {plan[2]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
