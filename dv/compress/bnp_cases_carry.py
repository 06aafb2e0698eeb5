#!/usr/bin/env python3
"""Jobs whose operands, state, outputs, weights and rings cross 16 MB boundaries and 4 KB pages."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bnp_compress as bc  # noqa: E402

LINE = 64
PAGE = 1 << 12
SPAN_16M = 1 << 24
FRAMES = 3

# Tenant 15 crosses 16 MB boundaries. Its rings and first stack take eleven of them, so the
# input of its first job crosses the twelfth at 2^36 and that carry runs up to bit 36. Tenant 3
# crosses 4 KB pages that lie on no 64 KB boundary.
CARRY_TENANT = 15
CARRY_BASE = (1 << 36) - 12 * SPAN_16M
CARRY_SIZE = 128 * SPAN_16M
PAGE_TENANT = 3
PAGE_BASE = 0x10_8000_0000
PAGE_SIZE = 0x1000_0000


class Straddler:
    """Allocator that lays one boundary of the granule inside every region it hands out.

    The boundary falls before line cut of the region, so lines 0 to cut - 1 lie below it.
    Boundaries on a multiple of avoid are skipped, and a random gap of up to three lines
    follows each region."""

    def __init__(self, base, granule, rng, avoid=None):
        self.next = base
        self.granule = granule
        self.avoid = avoid
        self.rng = rng
        self.boundaries = []

    def take(self, size, align=None, cut=None):
        lines = max(-(-size // LINE), 1)
        if lines < 2:
            raise ValueError("a region of one line cannot cross a boundary")
        if cut is None:
            cut = 1 + int(self.rng.integers(0, lines - 1))
        if not 0 < cut < lines:
            raise ValueError(f"cut {cut} outside a region of {lines} lines")
        boundary = -(-(self.next + LINE * cut) // self.granule) * self.granule
        while self.avoid and boundary % self.avoid == 0:
            boundary += self.granule
        start = boundary - LINE * cut
        self.boundaries.append(boundary)
        self.next = start + LINE * lines + LINE * int(self.rng.integers(0, 4))
        return start


# Two stacks with every recurrent layer type in both formats


def model_a(n):
    return [bc.lstm(8 * n, 4 * n, 4 * n, 2 * n, bc.INT8),
            bc.gru(4 * n, 4 * n, 2 * n, 3 * n, bc.INT4),
            bc.plstm(4 * n, 6 * n, 4 * n, 2 * n, n, 3 * n, bc.INT8, bc.INT4)]


def model_wide(n):
    """Vectors and cell-record parts longer than the operand loader's 64-beat requests."""
    return [bc.lstm(24 * n, 18 * n, 2 * n, 2 * n, bc.INT8),
            bc.gru(18 * n, 18 * n, 2 * n, 2 * n, bc.INT4)]


def model_b(n):
    return [bc.lstm(8 * n, 4 * n, 3 * n, 2 * n, bc.INT4),
            bc.gru(4 * n, 4 * n, 3 * n, 2 * n, bc.INT8),
            bc.plstm(4 * n, 6 * n, 4 * n, n, 2 * n, 4 * n, bc.INT4, bc.INT8)]


def state_parts(layers):
    """First line and length of every h and cell-record part of the state region."""
    parts = []
    first = 0
    for layer in layers:
        recurrent, _, cells = bc.widths(layer["type"], layer["H"], layer["P"])
        parts.append((first, recurrent))
        parts.append((first + recurrent, 2 * cells))
        first += recurrent + 2 * cells
    return parts


def frame_cut(width, frames, choice):
    """Boundary inside frame 1 (mid-frame, at its start, before its last line) or inside frame 0."""
    if frames < 2 or width < 4:
        raise ValueError("a frame cut needs two frames of four lines")
    return (width + width // 2 + 1, width, 2 * width - 1, width // 2)[choice % 4]


def job_regions(case, tenant, layers, frames, index, state_ptr=None):
    """Input, output, state and scratch of job index, each across a boundary of the tenant's
    allocator. Job index puts the boundary in state part index mod 6."""
    alloc = case.tenants[tenant]["alloc"]
    rng = case.rng
    state_bytes, scratch_bytes, out_bytes = bc.region_sizes(layers, frames)
    width_in = layers[0]["I"]
    out_widths = [bc.widths(layer["type"], layer["H"], layer["P"])[1] for layer in layers]

    input_ptr = alloc.take(LINE * frames * width_in, cut=frame_cut(width_in, frames, index))
    bc.random_columns(rng, case.image, input_ptr, frames * width_in)
    output_ptr = alloc.take(out_bytes, cut=frame_cut(out_widths[-1], frames, index + 1))

    if state_ptr is None:
        first, length = state_parts(layers)[index % 6]
        state_ptr = alloc.take(state_bytes, cut=first + length // 2 + 1)
        offset = state_ptr
        for layer in layers:
            recurrent, _, cells = bc.widths(layer["type"], layer["H"], layer["P"])
            bc.random_columns(rng, case.image, offset, recurrent)
            bc.random_cells(rng, case.image, offset + LINE * recurrent, cells)
            offset += LINE * (recurrent + 2 * cells)

    # Scratch across frame 1 of layer 0 on even jobs and of layer 1 on odd ones
    if index % 2 == 0:
        cut = frame_cut(out_widths[0], frames, index // 2)
    else:
        cut = frames * out_widths[0] + frame_cut(out_widths[1], frames, index // 2)
    scratch_ptr = alloc.take(scratch_bytes, cut=cut)
    return {"input_ptr": input_ptr, "output_ptr": output_ptr, "state_ptr": state_ptr,
            "scratch_ptr": scratch_ptr}


def wide_regions(case, tenant, layers, frames, index):
    """Regions of a two-layer wide stack with the boundary a few lines into a vector or part, so
    that a later request of the same vector starts above it. Job index picks state part index."""
    alloc = case.tenants[tenant]["alloc"]
    rng = case.rng
    state_bytes, scratch_bytes, out_bytes = bc.region_sizes(layers, frames)
    width_in = layers[0]["I"]
    out_widths = [bc.widths(layer["type"], layer["H"], layer["P"])[1] for layer in layers]

    input_ptr = alloc.take(LINE * frames * width_in, cut=width_in + 1 + index)
    bc.random_columns(rng, case.image, input_ptr, frames * width_in)
    output_ptr = alloc.take(out_bytes, cut=out_widths[-1] + 2 + index)
    first, _ = state_parts(layers)[index]
    state_ptr = alloc.take(state_bytes, cut=first + (1, 64, 5, 66)[index])
    offset = state_ptr
    for layer in layers:
        recurrent, _, cells = bc.widths(layer["type"], layer["H"], layer["P"])
        bc.random_columns(rng, case.image, offset, recurrent)
        bc.random_cells(rng, case.image, offset + LINE * recurrent, cells)
        offset += LINE * (recurrent + 2 * cells)
    scratch_ptr = alloc.take(scratch_bytes, cut=out_widths[0] * (1 + index % 2) + 3)
    return {"input_ptr": input_ptr, "output_ptr": output_ptr, "state_ptr": state_ptr,
            "scratch_ptr": scratch_ptr}


def crossing_tenant(case, tenant, base, size, granule, avoid=None, jobs=10):
    """Tenant whose window, rings and allocator are placed for crossings."""
    info = case.tenant(tenant, jobs_max=jobs)
    alloc = Straddler(base, granule, case.rng, avoid)
    info["alloc"] = alloc
    info["base"] = base
    info["limit"] = base + size - 1
    info["dring"] = alloc.take(LINE * info["dring_size"], cut=info["dring_size"] // 2)
    info["cring"] = alloc.take(16 * info["cring_size"], cut=1)
    return info


def crossing_jobs(case, tenant, wide=False):
    """Six jobs of an INT8 and INT4 stack with a state part each, two of the other stack, four of
    the wide stack if asked, and two jobs of a second doorbell that read the state the first ones
    left."""
    n = case.lanes
    group = 0
    jobs = []
    for specs, count in ((model_a(n), 6), (model_b(n), 2)):
        model_ptr, layers = case.model(tenant, specs)
        for index in range(count):
            regions = job_regions(case, tenant, layers, FRAMES, index)
            active = (1 << case.streams) - 1
            if index == 3:
                active = bc.random_bits(case.rng, case.streams) or 1
            case.job(tenant, model_ptr, regions, FRAMES, group=group, active=active,
                     reset=bc.random_bits(case.rng, case.streams))
            jobs.append((group, model_ptr, layers, regions, index))
            group += 1
    if wide:
        model_ptr, layers = case.model(tenant, model_wide(n))
        for index in range(4):
            regions = wide_regions(case, tenant, layers, FRAMES, index)
            case.job(tenant, model_ptr, regions, FRAMES, group=group,
                     reset=bc.random_bits(case.rng, case.streams))
            group += 1
    for group, model_ptr, layers, regions, index in (jobs[1], jobs[6]):
        follow = job_regions(case, tenant, layers, FRAMES, index + 2, state_ptr=regions["state_ptr"])
        case.job(tenant, model_ptr, follow, FRAMES, group=group, reset=0, batch=1)
    return jobs


def carry_case(size, seed=531):
    case = bc.Case(size, seed)
    crossing_tenant(case, CARRY_TENANT, CARRY_BASE, CARRY_SIZE, SPAN_16M, jobs=14)
    _, _, layers, regions, _ = crossing_jobs(case, CARRY_TENANT, wide=True)[0]
    first = regions["input_ptr"]
    if not first < 1 << 36 < first + LINE * FRAMES * layers[0]["I"]:
        raise ValueError("the input of the first job does not cross 2^36")
    crossing_tenant(case, PAGE_TENANT, PAGE_BASE, PAGE_SIZE, PAGE, avoid=1 << 16)
    crossing_jobs(case, PAGE_TENANT)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--size", choices=("pnr", "full"), default="pnr")
    args = parser.parse_args()
    carry_case(args.size).save(args.out, "addr_carry")
    return 0


if __name__ == "__main__":
    sys.exit(main())
