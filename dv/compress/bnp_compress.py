#!/usr/bin/env python3
"""Besra-NPU model compressor, memory image writer and integer model."""

import argparse
import math
import os
import struct
import sys

import numpy as np

SIZES = {"full": (16, 64, 1024), "pnr": (4, 8, 256)}

LSTM, PLSTM, GRU, FC = 0, 1, 2, 3
INT8, INT4 = 0, 1
ACT_NONE, ACT_RELU, ACT_SIGMOID, ACT_TANH = 0, 1, 2, 3
GATES = {LSTM: 4, PLSTM: 4, GRU: 3, FC: 1}
MAGIC = 0x4D504E42

ST_OK, ST_DESC, ST_WINDOW, ST_BUS, ST_FORMAT, ST_ABORTED = range(6)

X_SCALE = 1.0 / 32.0
H_SCALE = 1.0 / 128.0


# Sparse memory image of 64-byte lines


class Image:
    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        data = bytes(data)
        pos = 0
        while pos < len(data):
            line = (addr + pos) >> 6
            start = (addr + pos) & 63
            count = min(64 - start, len(data) - pos)
            buf = self.lines.setdefault(line, bytearray(64))
            buf[start:start + count] = data[pos:pos + count]
            pos += count

    def read(self, addr, length):
        out = bytearray(length)
        pos = 0
        while pos < length:
            line = (addr + pos) >> 6
            start = (addr + pos) & 63
            count = min(64 - start, length - pos)
            buf = self.lines.get(line)
            if buf is not None:
                out[pos:pos + count] = buf[start:start + count]
            pos += count
        return bytes(out)

    def copy(self):
        other = Image()
        other.lines = {key: bytearray(value) for key, value in self.lines.items()}
        return other

    def save(self, path, note):
        with open(path, "w") as handle:
            handle.write(f"# {note}\n")
            for line in sorted(self.lines):
                handle.write(f"{line << 6:010x} {bytes(reversed(self.lines[line])).hex()}\n")

    @staticmethod
    def load(path):
        image = Image()
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                addr, data = text.split()
                image.lines[int(addr, 16) >> 6] = bytearray(reversed(bytes.fromhex(data)))
        return image


class Allocator:
    def __init__(self, base, rng=None, align=64, page_offset=None):
        self.next = base
        self.rng = rng
        self.align = align
        self.page_offset = page_offset

    def take(self, size, align=None):
        align = align or self.align
        if self.page_offset is None:
            self.next = (self.next + align - 1) // align * align
        else:
            # Every buffer at the same offset into a 4 KB page, whatever alignment it asks for
            self.next = (self.next - self.page_offset + 4095) // 4096 * 4096 + self.page_offset
        addr = self.next
        self.next += max(size, 64)
        if self.rng is not None:
            self.next += 64 * int(self.rng.integers(0, 4))
        return addr


# Quantization and requantization pairs


def pick_rq(scale):
    """Largest shift that keeps the multiplier in 16 bits."""
    if scale <= 0:
        return 0, 0
    for shift in range(47, -1, -1):
        mult = int(round(scale * (1 << shift)))
        if mult < 65536:
            return mult, shift
    return 65535, 0


def pack_rq(pair):
    mult, shift = pair
    return (mult & 0xFFFF) | ((shift & 0x3F) << 16)


def prune_part(weights, base, k, lanes, rng=None):
    """Keep k entries per row, k / lanes per bank, largest magnitude first.

    The part covers columns base to base + width - 1, which need not start or end on a bank
    boundary, and the columns come back absolute."""
    rows, width = weights.shape
    per_bank = k // lanes
    magnitude = np.abs(weights)
    if rng is not None:
        magnitude = magnitude + rng.random((rows, width)) * 1e-9
    local = np.zeros((rows, per_bank, lanes), dtype=np.int64)
    for bank in range(lanes):
        candidates = np.array([index for index in range(width) if (base + index) % lanes == bank], dtype=np.int64)
        if len(candidates) < per_bank:
            raise ValueError(f"{k} nonzeros per row do not fit {width} columns from {base}")
        order = np.argsort(-magnitude[:, candidates], axis=1, kind="stable")[:, :per_bank]
        local[:, :, bank] = candidates[np.sort(order, axis=1)]
    values = np.take_along_axis(weights, local.reshape(rows, -1), axis=1)
    return local + base, values.reshape(rows, per_bank, lanes)


def quantize(values, fmt):
    top = 127 if fmt == INT8 else 7
    peak = float(np.max(np.abs(values))) if values.size else 0.0
    scale = peak / top if peak > 0 else 1.0
    return np.clip(np.rint(values / scale), -top - 1, top).astype(np.int64), scale


class Matrix:
    """A pruned, quantized matrix as groups of (column, value)."""

    def __init__(self, columns, values, fmt, kx):
        self.columns = columns
        self.values = values
        self.fmt = fmt
        self.kx = kx


def build_matrix(rng, rows, part_widths, part_ks, fmt, lanes, gate_count, gain, wild):
    """Prune each part and quantize per gate and part; returns matrix and scales."""
    column_parts = []
    value_parts = []
    base = 0
    float_parts = []
    for width, k in zip(part_widths, part_ks):
        if k == 0:
            base += width
            float_parts.append(None)
            continue
        dense = rng.normal(0.0, gain / math.sqrt(max(sum(part_ks), 1)), size=(rows, width))
        columns, values = prune_part(dense, base, k, lanes, rng)
        column_parts.append(columns)
        float_parts.append(values)
        base += width
    scales = np.zeros((gate_count, len(part_widths)))
    quant_parts = []
    for part, values in enumerate(float_parts):
        if values is None:
            continue
        quantized = np.zeros(values.shape, dtype=np.int64)
        for gate in range(gate_count):
            rows_of_gate = slice(gate, rows, gate_count)
            if wild:
                top = 127 if fmt == INT8 else 7
                quantized[rows_of_gate] = rng.integers(-top - 1, top + 1, size=values[rows_of_gate].shape)
                scales[gate, part] = 1.0
            else:
                quantized[rows_of_gate], scales[gate, part] = quantize(values[rows_of_gate], fmt)
        quant_parts.append(quantized)
    columns = np.concatenate(column_parts, axis=1)
    values = np.concatenate(quant_parts, axis=1)
    kx = part_ks[0]
    return Matrix(columns, values, fmt, kx), scales


def random_rq(rng):
    mult = int(rng.choice([0, 1, 65535, int(rng.integers(0, 65536))]))
    shift = int(rng.choice([0, 1, 47, int(rng.integers(0, 48))]))
    return mult, shift


# Packing


def pack_groups(matrix, lanes, eor_errors=(), reserved_errors=(), column_errors=()):
    """Weight-group beats of a matrix, with optional planted format faults."""
    rows, per_row, _ = matrix.columns.shape
    offsets = (matrix.columns // lanes).reshape(rows * per_row, lanes)
    values = matrix.values.reshape(rows * per_row, lanes)
    eor = np.zeros(rows * per_row, dtype=np.int64)
    eor[per_row - 1::per_row] = 1
    for group in eor_errors:
        eor[group] ^= 1
    for group, new_offset in column_errors:
        offsets[group, 0] = new_offset
    groups = rows * per_row
    if matrix.fmt == INT8:
        per_beat = 512 // (16 * lanes)
        entries = (values & 0xFF) | (offsets << 8)
        entries[:, 0] |= eor << 15
        for group, lane in reserved_errors:
            entries[group, lane] |= 1 << (14 if lane == 0 else int(14 + (group & 1)))
        beats = -(-groups // per_beat)
        flat = np.zeros(beats * per_beat * lanes, dtype="<u2")
        flat[:groups * lanes] = entries.reshape(-1)
        return flat.tobytes()
    per_beat = 480 // (10 * lanes)
    beats = -(-groups // per_beat)
    codes = np.zeros((beats * per_beat, lanes), dtype=np.int64)
    codes[:groups] = (values & 0xF) | (offsets << 4)
    bits = (codes[:, :, None] >> np.arange(10)[None, None, :]) & 1
    bits = bits.reshape(beats, per_beat * lanes * 10)
    flags = np.zeros((beats, 32), dtype=np.int64)
    padded_eor = np.zeros(beats * per_beat, dtype=np.int64)
    padded_eor[:groups] = eor
    flags[:, :per_beat] = padded_eor.reshape(beats, per_beat)
    for group, _ in reserved_errors:
        flags[group // per_beat, 31] = 1
    bits = np.concatenate([bits, flags], axis=1).astype(np.uint8)
    return np.packbits(bits, axis=1, bitorder="little").tobytes()


def pack_bias(bias_x, bias_h):
    rows = len(bias_x)
    pairs = np.zeros((rows, 2), dtype="<i4")
    pairs[:, 0] = bias_x
    pairs[:, 1] = bias_h
    data = pairs.tobytes()
    return data + bytes((-len(data)) % 64)


def pack_job(job):
    return struct.pack(
        "<IHBBQQQQQQQ", job["job_id"], job["group"], job["frames"], 0,
        job["active"], job["reset"], job["model_ptr"], job["input_ptr"],
        job["output_ptr"], job["state_ptr"], job["scratch_ptr"])


def pack_model_header(layers, magic=MAGIC):
    return struct.pack("<IIB", magic, 1, layers) + bytes(55)


def pack_layer(layer):
    type_fmt = layer["type"] | (layer.get("reserved_type", 0) << 2) | (layer["gate_fmt"] << 4) \
        | (layer["proj_fmt"] << 5) | (layer["fc_act"] << 6)
    head = struct.pack(
        "<BBHHHHHHHQQQQ", type_fmt, 0, layer["I"], layer["H"], layer["P"], layer["kx"],
        layer["kh"], layer["kp"], 0, layer["gate_wptr"], layer["gate_bptr"],
        layer["proj_wptr"], layer["proj_bptr"])
    pairs = [pack_rq(pair) for pair in layer["gate_rq"]] + [pack_rq(layer["proj_rq"]), pack_rq(layer["out_rq"])]
    return head + struct.pack("<10I", *pairs) + bytes(40)


def widths(layer_type, cells, proj):
    """Recurrent width, output width and cell records of a layer."""
    if layer_type == LSTM or layer_type == GRU:
        return cells, cells, cells
    if layer_type == PLSTM:
        return proj, proj, cells
    return 0, cells, 0


# Layer construction from float weights


def make_layer(rng, lanes, spec, in_scale, wild=False):
    """Build one layer's quantized matrices, biases and pairs; returns the layer and its output scale."""
    layer_type = spec["type"]
    cells, proj, width_in = spec["H"], spec.get("P", 0), spec["I"]
    recurrent, _, _ = widths(layer_type, cells, proj)
    gate_count = GATES[layer_type]
    rows = cells * gate_count
    kx, kh = spec["kx"], spec["kh"]
    gate_fmt = spec.get("gate_fmt", INT8)
    proj_fmt = spec.get("proj_fmt", INT8)
    fc_act = spec.get("fc_act", ACT_NONE)
    part_widths = [width_in, recurrent] if recurrent else [width_in]
    part_ks = [kx, kh] if recurrent else [kx]
    gate, scales = build_matrix(rng, rows, part_widths, part_ks, gate_fmt, lanes, gate_count, 2.5, wild)
    gate.kx = kx

    part_scale = [in_scale, H_SCALE]
    gate_rq = [(0, 0)] * 8
    for index in range(min(gate_count, 4)):
        for part in range(len(part_widths)):
            if wild:
                gate_rq[2 * index + part] = random_rq(rng)
            elif part_ks[part]:
                gate_rq[2 * index + part] = pick_rq(scales[index, part] * part_scale[part] * 4096)

    if wild:
        bias_x = rng.integers(-2 ** 31, 2 ** 31, size=rows)
        bias_h = rng.integers(-2 ** 31, 2 ** 31, size=rows)
        extreme = rng.random(rows) < 0.5
        bias_x[extreme] = rng.integers(-2 ** 16, 2 ** 16, size=int(extreme.sum()))
        bias_h[extreme] = rng.integers(-2 ** 16, 2 ** 16, size=int(extreme.sum()))
    else:
        float_bias = rng.normal(0.0, 0.3, size=rows)
        if layer_type in (LSTM, PLSTM):
            float_bias[1::4] += 1.0
        gate_of_row = np.arange(rows) % gate_count
        if kx:
            unit_x = scales[gate_of_row, 0] * in_scale
            bias_x = np.rint(float_bias / unit_x).astype(np.int64)
        else:
            bias_x = np.zeros(rows, dtype=np.int64)
        if recurrent and kh:
            unit_h = scales[gate_of_row, 1] * H_SCALE
            bias_h = np.rint(rng.normal(0.0, 0.05, size=rows) / unit_h).astype(np.int64)
        else:
            bias_h = np.zeros(rows, dtype=np.int64)
    bias_x = np.clip(bias_x, -2 ** 31, 2 ** 31 - 1)
    bias_h = np.clip(bias_h, -2 ** 31, 2 ** 31 - 1)

    layer = {
        "type": layer_type, "gate_fmt": gate_fmt, "proj_fmt": proj_fmt, "fc_act": fc_act,
        "I": width_in, "H": cells, "P": proj, "kx": kx, "kh": kh, "kp": spec.get("kp", 0),
        "gate": gate, "gate_bias": (bias_x, bias_h), "proj": None, "proj_bias": None,
        "gate_rq": gate_rq, "proj_rq": (0, 0), "out_rq": (0, 0),
    }

    out_scale = H_SCALE
    if layer_type in (LSTM, PLSTM):
        layer["out_rq"] = random_rq(rng) if wild else pick_rq(128.0 / 16384.0)
    elif layer_type == GRU:
        layer["out_rq"] = random_rq(rng) if wild else pick_rq(128.0 / 2048.0)
    else:
        out_scale = X_SCALE
        if wild:
            layer["gate_rq"][0] = random_rq(rng)
            layer["out_rq"] = random_rq(rng)
        elif fc_act in (ACT_SIGMOID, ACT_TANH):
            layer["out_rq"] = pick_rq(1.0 / (16384.0 * X_SCALE))
            layer["gate_rq"][0] = pick_rq(scales[0, 0] * in_scale * 4096)
        else:
            layer["gate_rq"][0] = pick_rq(scales[0, 0] * in_scale / X_SCALE)

    if layer_type == PLSTM:
        kp = spec["kp"]
        matrix, pscales = build_matrix(rng, proj, [cells], [kp], proj_fmt, lanes, 1, 0.8, wild)
        matrix.kx = kp
        layer["proj"] = matrix
        if wild:
            layer["proj_rq"] = random_rq(rng)
            layer["proj_bias"] = (rng.integers(-2 ** 20, 2 ** 20, size=proj), rng.integers(-9, 9, size=proj))
        else:
            layer["proj_rq"] = pick_rq(pscales[0, 0] * H_SCALE / H_SCALE)
            unit = pscales[0, 0] * H_SCALE
            layer["proj_bias"] = (np.rint(rng.normal(0.0, 0.05, size=proj) / unit).astype(np.int64),
                                  rng.integers(-9, 9, size=proj))
    return layer, out_scale


def place_model(image, alloc, layers, faults=None):
    """Write weights, biases, layer descriptors and the model header; returns model_ptr."""
    faults = faults or {}
    for index, layer in enumerate(layers):
        lanes = layer["lanes"]
        gate_faults = faults.get(("gate", index), {})
        data = pack_groups(layer["gate"], lanes, **gate_faults)
        layer["gate_wptr"] = alloc.take(len(data))
        image.write(layer["gate_wptr"], data)
        data = pack_bias(*layer["gate_bias"])
        layer["gate_bptr"] = alloc.take(len(data))
        image.write(layer["gate_bptr"], data)
        if layer["proj"] is not None:
            proj_faults = faults.get(("proj", index), {})
            data = pack_groups(layer["proj"], lanes, **proj_faults)
            layer["proj_wptr"] = alloc.take(len(data))
            image.write(layer["proj_wptr"], data)
            data = pack_bias(*layer["proj_bias"])
            layer["proj_bptr"] = alloc.take(len(data))
            image.write(layer["proj_bptr"], data)
        else:
            layer.setdefault("proj_wptr", 0)
            layer.setdefault("proj_bptr", 0)
    model_ptr = alloc.take(64 + 128 * len(layers))
    image.write(model_ptr, pack_model_header(len(layers), faults.get("magic", MAGIC)))
    for index, layer in enumerate(layers):
        packed = bytearray(pack_layer(layer))
        for offset, value in faults.get(("desc", index), {}).items():
            packed[offset] = value
        image.write(model_ptr + 64 + 128 * index, bytes(packed))
    return model_ptr


def region_sizes(layers, frames):
    state = sum(64 * (widths(l["type"], l["H"], l["P"])[0] + 2 * widths(l["type"], l["H"], l["P"])[2]) for l in layers)
    scratch = sum(64 * frames * widths(l["type"], l["H"], l["P"])[1] for l in layers[:-1])
    out = 64 * frames * widths(layers[-1]["type"], layers[-1]["H"], layers[-1]["P"])[1]
    return state, scratch, out


def random_bits(rng, bits):
    return int.from_bytes(rng.bytes(8), "little") & ((1 << bits) - 1)


def random_columns(rng, image, addr, count):
    image.write(addr, rng.integers(-128, 128, size=64 * count).astype(np.int8).tobytes())


def random_cells(rng, image, addr, count, span=4096):
    image.write(addr, rng.integers(-span, span, size=64 * count).astype("<i2").tobytes())


# Integer model


def sat(values, low, high):
    return np.clip(values, low, high)


def rq(values, mult, shift):
    product = np.asarray(values, dtype=np.int64) * np.asarray(mult, dtype=np.int64)
    if np.isscalar(shift) or np.ndim(shift) == 0:
        shift = int(shift)
        if shift == 0:
            return product
        quotient = product >> shift
        remainder = product - (quotient << shift)
        half = 1 << (shift - 1)
        bump = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
        return quotient + bump.astype(np.int64)
    raise ValueError("scalar shift expected")


def activation_table(function):
    return np.array([math.floor(function(k / 16.0) * 16384.0 + 0.5) for k in range(129)], dtype=np.int64)


SIGMOID_TABLE = activation_table(lambda x: 1.0 / (1.0 + math.exp(-x)))
TANH_TABLE = activation_table(math.tanh)


def activate(values, table, is_sigmoid):
    magnitude = np.abs(values)
    segment = np.minimum(magnitude >> 8, 127)
    fraction = magnitude & 0xFF
    slope = table[segment + 1] - table[segment]
    result = table[segment] + ((slope * fraction + 128) >> 8)
    if is_sigmoid:
        return np.where(values < 0, 16384 - result, result)
    return np.where(values < 0, -result, result)


def sigmoid(values):
    return activate(values, SIGMOID_TABLE, True)


def tanh(values):
    return activate(values, TANH_TABLE, False)


class FormatError(Exception):
    pass


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_matrix(image, pointer, fmt, rows, kx, k, lanes, limits):
    """Read a matrix's groups back from memory and check every row."""
    per_row = k // lanes
    groups = rows * per_row
    if fmt == INT8:
        per_beat = 512 // (16 * lanes)
    else:
        per_beat = 480 // (10 * lanes)
    beats = -(-groups // per_beat)
    raw = image.read(pointer, 64 * beats)
    if fmt == INT8:
        entries = np.frombuffer(raw, dtype="<u2").astype(np.int64).reshape(beats * per_beat, lanes)[:groups]
        values = entries & 0xFF
        values = np.where(values >= 128, values - 256, values)
        offsets = (entries >> 8) & 0x3F
        eor = (entries[:, 0] >> 15) & 1
        reserved = ((entries >> 14) & 1).any(axis=1) | ((entries[:, 1:] >> 15) & 1).any(axis=1)
    else:
        bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8).reshape(beats, 64), axis=1, bitorder="little").astype(np.int64)
        codes_bits = bits[:, :480].reshape(beats, per_beat, lanes, 10)
        codes = (codes_bits << np.arange(10)[None, None, None, :]).sum(axis=3).reshape(beats * per_beat, lanes)[:groups]
        values = codes & 0xF
        values = np.where(values >= 8, values - 16, values)
        offsets = codes >> 4
        eor = bits[:, 480:480 + per_beat].reshape(-1)[:groups]
        spare = bits[:, 480 + per_beat:].any(axis=1)
        reserved = np.repeat(spare, per_beat)[:groups]
    columns = offsets * lanes + np.arange(lanes)[None, :]
    expected_eor = np.zeros(groups, dtype=np.int64)
    expected_eor[per_row - 1::per_row] = 1
    in_x = (np.arange(groups) % per_row) < kx // lanes
    low = np.where(in_x, 0, limits[0])[:, None]
    high = np.where(in_x, limits[0], limits[1])[:, None]
    bad = (eor != expected_eor) | reserved | ((columns < low) | (columns >= high)).any(axis=1)
    if bad.any():
        raise FormatError()
    return columns.reshape(rows, k), values.reshape(rows, k)


def read_bias(image, pointer, rows):
    pairs = np.frombuffer(image.read(pointer, 8 * rows), dtype="<i4").astype(np.int64).reshape(rows, 2)
    return pairs[:, 0], pairs[:, 1]


def accumulate(columns, values, operands, start, stop):
    total = np.zeros((columns.shape[0], operands.shape[1]), dtype=np.int64)
    for index in range(start, stop):
        total += values[:, index, None] * operands[columns[:, index]]
    return total


def read_columns(image, addr, count):
    return np.frombuffer(image.read(addr, 64 * count), dtype=np.int8).astype(np.int64).reshape(count, 64)


def read_cells(image, addr, count):
    return np.frombuffer(image.read(addr, 128 * count), dtype="<i2").astype(np.int64).reshape(count, 64)


def write_columns(image, addr, values, active):
    data = values.astype(np.int8)
    for column in range(values.shape[0]):
        line = addr + 64 * column
        old = bytearray(image.read(line, 64))
        for stream in active:
            old[stream] = int(data[column, stream]) & 0xFF
        image.write(line, bytes(old))


def write_cells(image, addr, values, active):
    data = values.astype("<i2")
    for cell in range(values.shape[0]):
        base = addr + 128 * cell
        old = bytearray(image.read(base, 128))
        raw = data[cell].tobytes()
        for stream in active:
            old[2 * stream:2 * stream + 2] = raw[2 * stream:2 * stream + 2]
        image.write(base, bytes(old))


def parse_layer(raw):
    word = int.from_bytes(raw, "little")
    layer = {
        "type": field(word, 0, 2), "reserved_type": field(word, 2, 2), "gate_fmt": field(word, 4, 1),
        "proj_fmt": field(word, 5, 1), "fc_act": field(word, 6, 2), "I": field(word, 16, 16),
        "H": field(word, 32, 16), "P": field(word, 48, 16), "kx": field(word, 64, 16),
        "kh": field(word, 80, 16), "kp": field(word, 96, 16), "gate_wptr": field(word, 128, 64),
        "gate_bptr": field(word, 192, 64), "proj_wptr": field(word, 256, 64),
        "proj_bptr": field(word, 320, 64),
    }
    pairs = [field(word, 384 + 32 * index, 32) for index in range(10)]
    layer["rq"] = [(pair & 0xFFFF, (pair >> 16) & 0x3F) for pair in pairs]
    return layer


def pointer_ok(value):
    return value % 64 == 0 and value < (1 << 40)


def validate(job, layers, lanes, streams, max_cols):
    """First failing field as (code, layer), or None."""
    if not 1 <= job["frames"] <= 64:
        return 0x01, 0
    if job["active"] == 0 or job["active"] >> streams:
        return 0x02, 0
    if job["reset"] >> streams:
        return 0x08, 0
    for code, name in zip(range(3, 8), ["model_ptr", "input_ptr", "output_ptr", "state_ptr", "scratch_ptr"]):
        if not pointer_ok(job[name]):
            return code, 0
    if job["magic"] != MAGIC:
        return 0x10, 0
    if not 1 <= job["layers"] <= 8:
        return 0x11, 0
    previous_out = None
    for index, layer in enumerate(layers):
        kind, width_in, cells, proj = layer["type"], layer["I"], layer["H"], layer["P"]
        recurrent, out, _ = widths(kind, cells, proj)
        if layer["reserved_type"]:
            return 0x20, index
        if index == 0 and (width_in == 0 or width_in % lanes):
            return 0x21, index
        if cells == 0 or cells * GATES[kind] > 4096 or (kind == PLSTM and cells > max_cols):
            return 0x22, index
        if kind == PLSTM:
            if proj == 0 or proj > 4096:
                return 0x23, index
        elif proj:
            return 0x23, index
        if width_in + recurrent > max_cols:
            return 0x21, index
        if layer["kx"] % lanes or layer["kx"] > width_in:
            return 0x24, index
        if layer["kh"] % lanes or layer["kh"] > recurrent or layer["kx"] + layer["kh"] == 0:
            return 0x25, index
        if kind == PLSTM:
            if layer["kp"] == 0 or layer["kp"] % lanes or layer["kp"] > cells:
                return 0x26, index
        elif layer["kp"]:
            return 0x26, index
        if index > 0 and width_in != previous_out:
            return 0x27, index
        pointers = ["gate_wptr", "gate_bptr"] + (["proj_wptr", "proj_bptr"] if kind == PLSTM else [])
        for code, name in zip(range(0x28, 0x2C), pointers):
            if not pointer_ok(layer[name]):
                return code, index
        if kind in (LSTM, PLSTM):
            used = list(range(8)) + [9] + ([8] if kind == PLSTM else [])
        elif kind == GRU:
            used = list(range(6)) + [9]
        else:
            used = [0] + ([9] if layer["fc_act"] in (ACT_SIGMOID, ACT_TANH) else [])
        if any(layer["rq"][entry][1] > 47 for entry in used):
            return 0x2C, index
        previous_out = out
    return None


def run_job(image, desc_addr, lanes, streams, max_cols):
    """Run one job on the image in place; returns the completion record fields."""
    raw = int.from_bytes(image.read(desc_addr, 64), "little")
    job = {
        "job_id": field(raw, 0, 32), "group": field(raw, 32, 16), "frames": field(raw, 48, 8),
        "active": field(raw, 64, 64), "reset": field(raw, 128, 64), "model_ptr": field(raw, 192, 64),
        "input_ptr": field(raw, 256, 64), "output_ptr": field(raw, 320, 64),
        "state_ptr": field(raw, 384, 64), "scratch_ptr": field(raw, 448, 64),
    }
    record = {"job_id": job["job_id"], "status": ST_OK, "field": 0, "layer": 0, "frame": 0}
    header = int.from_bytes(image.read(job["model_ptr"], 64), "little") if pointer_ok(job["model_ptr"]) else 0
    job["magic"] = field(header, 0, 32)
    job["layers"] = field(header, 64, 8)
    layers = []
    if 1 <= job["layers"] <= 8 and pointer_ok(job["model_ptr"]):
        for index in range(job["layers"]):
            layers.append(parse_layer(image.read(job["model_ptr"] + 64 + 128 * index, 128)))
    failure = validate(job, layers, lanes, streams, max_cols)
    if failure:
        record.update(status=ST_DESC, field=failure[0], layer=failure[1])
        return record

    # Weight rows of every layer, checked before any step
    frames = job["frames"]
    decoded = []
    for index, layer in enumerate(layers):
        kind = layer["type"]
        recurrent, out, cell_records = widths(kind, layer["H"], layer["P"])
        rows = layer["H"] * GATES[kind]
        try:
            gate = decode_matrix(image, layer["gate_wptr"], layer["gate_fmt"], rows, layer["kx"],
                                 layer["kx"] + layer["kh"], lanes, (layer["I"], layer["I"] + recurrent))
            proj = None
            if kind == PLSTM:
                proj = decode_matrix(image, layer["proj_wptr"], layer["proj_fmt"], layer["P"], layer["kp"],
                                     layer["kp"], lanes, (layer["H"], layer["H"]))
        except FormatError:
            record.update(status=ST_FORMAT, layer=index)
            return record
        decoded.append((gate, proj))

    # Region bases
    state_base = []
    offset = job["state_ptr"]
    for layer in layers:
        recurrent, out, cell_records = widths(layer["type"], layer["H"], layer["P"])
        state_base.append((offset, offset + 64 * recurrent))
        offset += 64 * (recurrent + 2 * cell_records)
    out_base = []
    offset = job["scratch_ptr"]
    for index, layer in enumerate(layers):
        out = widths(layer["type"], layer["H"], layer["P"])[1]
        out_base.append(job["output_ptr"] if index == len(layers) - 1 else offset)
        offset += 64 * frames * out

    active = [stream for stream in range(streams) if (job["active"] >> stream) & 1]
    reset = np.array([(job["reset"] >> stream) & 1 for stream in range(64)], dtype=bool)
    for index, layer in enumerate(layers):
        kind = layer["type"]
        recurrent, out, cell_records = widths(kind, layer["H"], layer["P"])
        x_base = job["input_ptr"] if index == 0 else out_base[index - 1]
        h_base, c_base = state_base[index]
        (gate_columns, gate_values), proj = decoded[index]
        bias_x, bias_h = read_bias(image, layer["gate_bptr"], layer["H"] * GATES[kind])
        if kind == PLSTM:
            proj_bias_x, _ = read_bias(image, layer["proj_bptr"], layer["P"])
        for frame in range(frames):
            x_part = read_columns(image, x_base + 64 * frame * layer["I"], layer["I"])
            h_prev = read_columns(image, h_base, recurrent)
            c_prev = read_cells(image, c_base, cell_records)
            if frame == 0:
                h_prev[:, reset] = 0
                c_prev[:, reset] = 0
            operands = np.concatenate([x_part, h_prev], axis=0)
            kx = layer["kx"]
            k = layer["kx"] + layer["kh"]
            acc_x = accumulate(gate_columns, gate_values, operands, 0, kx)
            acc_h = accumulate(gate_columns, gate_values, operands, kx, k)
            sum_x = sat(acc_x + bias_x[:, None], -2 ** 31, 2 ** 31 - 1)
            sum_h = sat(acc_h + bias_h[:, None], -2 ** 31, 2 ** 31 - 1)
            pairs = layer["rq"]
            if kind == FC:
                mult, shift = pairs[0]
                scaled = rq(sum_x, mult, shift)
                if layer["fc_act"] == ACT_NONE:
                    result = sat(scaled, -128, 127)
                elif layer["fc_act"] == ACT_RELU:
                    result = np.maximum(0, sat(scaled, -128, 127))
                else:
                    pre = sat(sat(scaled, -2 ** 23, 2 ** 23 - 1), -32767, 32767)
                    act = sigmoid(pre) if layer["fc_act"] == ACT_SIGMOID else tanh(pre)
                    result = sat(rq(act, *pairs[9]), -128, 127)
                write_columns(image, out_base[index] + 64 * frame * out, result, active)
                continue
            gate_count = GATES[kind]
            pre_x = []
            pre_h = []
            for gate in range(gate_count):
                rows = slice(gate, None, gate_count)
                pre_x.append(sat(rq(sum_x[rows], *pairs[2 * gate]), -2 ** 23, 2 ** 23 - 1))
                pre_h.append(sat(rq(sum_h[rows], *pairs[2 * gate + 1]), -2 ** 23, 2 ** 23 - 1))
            if kind == GRU:
                r = sigmoid(sat(pre_x[0] + pre_h[0], -32767, 32767))
                z = sigmoid(sat(pre_x[1] + pre_h[1], -32767, 32767))
                scaled_h = sat(rq(pre_h[2], r, 14), -2 ** 23, 2 ** 23 - 1)
                n = tanh(sat(pre_x[2] + scaled_h, -32767, 32767))
                h_cell = sat(rq(8 * z * c_prev + (16384 - z) * n, 1, 17), -32768, 32767)
                h_new = sat(rq(h_cell, *pairs[9]), -128, 127)
                write_columns(image, out_base[index] + 64 * frame * out, h_new, active)
                write_columns(image, h_base, h_new, active)
                write_cells(image, c_base, h_cell, active)
                continue
            i_gate = sigmoid(sat(pre_x[0] + pre_h[0], -32767, 32767))
            f_gate = sigmoid(sat(pre_x[1] + pre_h[1], -32767, 32767))
            g_gate = tanh(sat(pre_x[2] + pre_h[2], -32767, 32767))
            o_gate = sigmoid(sat(pre_x[3] + pre_h[3], -32767, 32767))
            cell = sat(rq(8 * f_gate * c_prev + i_gate * g_gate, 1, 17), -32768, 32767)
            cell_tanh = tanh(sat(2 * cell, -32767, 32767))
            h_q = rq(o_gate * cell_tanh, 1, 14)
            h_new = sat(rq(h_q, *pairs[9]), -128, 127)
            write_cells(image, c_base, cell, active)
            if kind == PLSTM:
                proj_columns, proj_values = proj
                acc = accumulate(proj_columns, proj_values, h_new, 0, layer["kp"])
                sums = sat(acc + proj_bias_x[:, None], -2 ** 31, 2 ** 31 - 1)
                h_new = sat(rq(sums, *pairs[8]), -128, 127)
            write_columns(image, out_base[index] + 64 * frame * out, h_new, active)
            write_columns(image, h_base, h_new, active)
    return record


def job_charge(image, desc_addr, lanes, streams):
    """Array cycles of a job: per step and matrix, the larger engine's share of the units, times
    the rows of a unit and the cycles of a row."""
    raw = int.from_bytes(image.read(desc_addr, 64), "little")
    frames, model_ptr = field(raw, 48, 8), field(raw, 192, 64)
    header = int.from_bytes(image.read(model_ptr, 64), "little")
    per_stream = streams // min(16, streams)
    total = 0
    for index in range(field(header, 64, 8)):
        layer = parse_layer(image.read(model_ptr + 64 + 128 * index, 128))
        matrices = [(layer["H"], GATES[layer["type"]], layer["kx"] + layer["kh"])]
        if layer["type"] == PLSTM:
            matrices.append((layer["P"], 1, layer["kp"]))
        for units, rows_per_unit, k in matrices:
            total += frames * -(-units // 2) * rows_per_unit * max(k // lanes, per_stream)
    return total


# Cases


class Case:
    """Memory image plus tenant rings and jobs, written as <name>.mem and <name>.jobs."""

    def __init__(self, size, seed):
        self.size = size
        self.lanes, self.streams, self.max_cols = SIZES[size]
        self.rng = np.random.default_rng(seed)
        self.image = Image()
        self.tenants = {}
        self.jobs = []

    def tenant(self, tenant, jobs_max=8, page_offset=None):
        base = 0x10_0000_0000 + tenant * 0x1000_0000
        alloc = Allocator(base, self.rng, page_offset=page_offset)
        dring_size = jobs_max + 1
        cring_size = jobs_max + 2
        dring = alloc.take(64 * dring_size, 4096)
        cring = alloc.take(16 * cring_size, 64)
        self.tenants[tenant] = {"alloc": alloc, "dring": dring, "dring_size": dring_size,
                                "cring": cring, "cring_size": cring_size, "count": 0,
                                "base": base, "limit": base + 0x1000_0000 - 1}
        return self.tenants[tenant]

    def model(self, tenant, specs, wild=False, faults=None, align=None):
        info = self.tenants[tenant]
        scale = X_SCALE
        layers = []
        for spec in specs:
            layer, scale = make_layer(self.rng, self.lanes, spec, scale, wild)
            layer["lanes"] = self.lanes
            layers.append(layer)
        if align:
            info["alloc"].align = align
        return place_model(self.image, info["alloc"], layers, faults), layers

    def regions(self, tenant, layers, frames, align=None):
        """Input, output, state and scratch regions, filled with random data."""
        info = self.tenants[tenant]
        alloc = info["alloc"]
        state, scratch, out = region_sizes(layers, frames)
        in_width = layers[0]["I"]
        input_ptr = alloc.take(64 * frames * in_width, align)
        random_columns(self.rng, self.image, input_ptr, frames * in_width)
        output_ptr = alloc.take(out, align)
        state_ptr = alloc.take(state, align)
        offset = state_ptr
        for layer in layers:
            recurrent, _, cell_records = widths(layer["type"], layer["H"], layer["P"])
            random_columns(self.rng, self.image, offset, recurrent)
            random_cells(self.rng, self.image, offset + 64 * recurrent, cell_records)
            offset += 64 * (recurrent + 2 * cell_records)
        scratch_ptr = alloc.take(scratch, align)
        return {"input_ptr": input_ptr, "output_ptr": output_ptr, "state_ptr": state_ptr,
                "scratch_ptr": scratch_ptr}

    def job(self, tenant, model_ptr, regions, frames, group, active=None, reset=0, batch=0, job_id=None,
            overrides=None):
        info = self.tenants[tenant]
        slot = info["count"]
        info["count"] += 1
        if slot >= info["dring_size"] - 1:
            raise ValueError("descriptor ring too small")
        job = {"job_id": job_id if job_id is not None else (tenant << 24) | (len(self.jobs) + 1),
               "group": group, "frames": frames,
               "active": active if active is not None else (1 << self.streams) - 1,
               "reset": reset, "model_ptr": model_ptr}
        job.update(regions)
        job.update(overrides or {})
        desc_addr = info["dring"] + 64 * slot
        self.image.write(desc_addr, pack_job(job))
        self.jobs.append({"tenant": tenant, "slot": slot, "desc": desc_addr, "batch": batch, "job": job})
        return job

    def save(self, directory, name, expect=False):
        os.makedirs(directory, exist_ok=True)
        note = f"generated by bnp_compress.py ({name}, {self.size})"
        self.image.save(os.path.join(directory, f"{name}.mem"), note)
        lines = [f"# {note}", f"size {self.lanes} {self.streams}"]
        for tenant, info in sorted(self.tenants.items()):
            lines.append(f"tenant {tenant} {info['dring']:x} {info['dring_size']} {info['cring']:x} "
                         f"{info['cring_size']} {info['base']:x} {info['limit']:x}")
        for entry in self.jobs:
            job = entry["job"]
            lines.append(f"job {entry['tenant']} {entry['slot']} {entry['desc']:x} {job['job_id']:x} "
                         f"{job['group']} {entry['batch']}")
        if expect:
            result = self.image.copy()
            for entry in self.jobs:
                record = run_job(result, entry["desc"], self.lanes, self.streams, self.max_cols)
                lines.append(f"expect {record['job_id']:x} {record['status']} {record['field']:x} "
                             f"{record['layer']} {record['frame']}")
                if record["status"] == ST_OK:
                    lines.append(f"charge {record['job_id']:x} "
                                 f"{job_charge(result, entry['desc'], self.lanes, self.streams)}")
            result.save(os.path.join(directory, f"{name}.exp"), note + ", expected by the integer model")
        with open(os.path.join(directory, f"{name}.jobs"), "w") as handle:
            handle.write("\n".join(lines) + "\n")


def lstm(width_in, cells, kx, kh, fmt=INT8):
    return {"type": LSTM, "I": width_in, "H": cells, "kx": kx, "kh": kh, "gate_fmt": fmt}


def plstm(width_in, cells, proj, kx, kh, kp, fmt=INT8, proj_fmt=INT8):
    return {"type": PLSTM, "I": width_in, "H": cells, "P": proj, "kx": kx, "kh": kh, "kp": kp,
            "gate_fmt": fmt, "proj_fmt": proj_fmt}


def gru(width_in, cells, kx, kh, fmt=INT8):
    return {"type": GRU, "I": width_in, "H": cells, "kx": kx, "kh": kh, "gate_fmt": fmt}


def fc(width_in, rows, kx, act=ACT_NONE, fmt=INT8):
    return {"type": FC, "I": width_in, "H": rows, "kx": kx, "kh": 0, "gate_fmt": fmt, "fc_act": act}


def reference_layer():
    return plstm(512, 1024, 512, 128, 128, 256)


def case_ref_step(seed=11, jobs=1):
    case = Case("full", seed)
    case.tenant(0, jobs_max=max(jobs, 2))
    model_ptr, layers = case.model(0, [reference_layer()], align=4096)
    for index in range(jobs):
        regions = case.regions(0, layers, 1, align=4096)
        case.job(0, model_ptr, regions, 1, group=index, reset=random_bits(case.rng, 64))
    return case


def case_multi_layer(seed=21):
    case = Case("full", seed)
    lanes = case.lanes
    case.tenant(0)
    specs = [lstm(2 * lanes, 2 * lanes, lanes, lanes), plstm(2 * lanes, 4 * lanes, 2 * lanes, lanes, lanes, 2 * lanes),
             fc(2 * lanes, 3 * lanes, 2 * lanes, ACT_TANH), lstm(3 * lanes, 2 * lanes, 2 * lanes, 2 * lanes)]
    model_ptr, layers = case.model(0, specs)
    regions = case.regions(0, layers, 8)
    case.job(0, model_ptr, regions, 8, group=5, batch=0)
    second = dict(regions)
    second["input_ptr"] = case.tenants[0]["alloc"].take(64 * 8 * specs[0]["I"])
    random_columns(case.rng, case.image, second["input_ptr"], 8 * specs[0]["I"])
    active = ((1 << case.streams) - 1) & ~(1 << 3)
    case.job(0, model_ptr, second, 8, group=5, active=active, reset=1 << 6, batch=1)
    return case


def case_two_tenants(seed=31):
    case = Case("full", seed)
    lanes = case.lanes
    for tenant in (2, 9):
        case.tenant(tenant)
        specs = [plstm(4 * lanes, 8 * lanes, 4 * lanes, 2 * lanes, 2 * lanes, 4 * lanes)]
        model_ptr, layers = case.model(tenant, specs)
        for group in range(3):
            regions = case.regions(tenant, layers, 2)
            case.job(tenant, model_ptr, regions, 2, group=group, reset=random_bits(case.rng, 64))
    return case


def case_gru(seed=41):
    case = Case("full", seed)
    lanes = case.lanes
    case.tenant(1)
    specs = [gru(2 * lanes, 4 * lanes, 2 * lanes, 2 * lanes), gru(4 * lanes, 2 * lanes, 2 * lanes, lanes, INT4)]
    model_ptr, layers = case.model(1, specs)
    regions = case.regions(1, layers, 6)
    case.job(1, model_ptr, regions, 6, group=0, reset=0x0F0F)
    return case


def case_int4(seed=51):
    case = Case("full", seed)
    lanes = case.lanes
    case.tenant(0)
    specs = [plstm(4 * lanes, 4 * lanes, 2 * lanes, 2 * lanes, lanes, 2 * lanes, INT4, INT4),
             fc(2 * lanes, 2 * lanes, 2 * lanes, ACT_RELU, INT4), fc(2 * lanes, lanes, lanes, ACT_SIGMOID, INT4)]
    model_ptr, layers = case.model(0, specs)
    regions = case.regions(0, layers, 4)
    case.job(0, model_ptr, regions, 4, group=0)
    return case


def case_block_reset(seed=61):
    """Two jobs of tenant 0 cut by the reset, then one job of tenant 1."""
    case = Case("full", seed)
    lanes = case.lanes
    for tenant, jobs in ((0, 2), (1, 1)):
        case.tenant(tenant)
        specs = [plstm(8 * lanes, 16 * lanes, 8 * lanes, 4 * lanes, 4 * lanes, 8 * lanes)]
        model_ptr, layers = case.model(tenant, specs)
        for group in range(jobs):
            regions = case.regions(tenant, layers, 4)
            case.job(tenant, model_ptr, regions, 4, group=group, batch=tenant)
    return case


def random_spec(rng, lanes, max_cols, width_in, kind, fmt, proj_fmt):
    """Random layer with K from LANES up to dense."""
    def pick_k(limit):
        return lanes * int(rng.integers(1, limit // lanes + 1))
    limit_cells = max(lanes, (max_cols - width_in) // lanes * lanes)
    cells = lanes * int(rng.integers(1, min(limit_cells, 4 * lanes) // lanes + 1))
    if kind == FC:
        return fc(width_in, cells, pick_k(width_in), int(rng.integers(0, 4)), fmt)
    if kind == PLSTM:
        proj = lanes * int(rng.integers(1, min(cells, max_cols - width_in) // lanes + 1))
        return plstm(width_in, cells, proj, pick_k(width_in), pick_k(proj), pick_k(cells), fmt, proj_fmt)
    if kind == GRU:
        return gru(width_in, cells, pick_k(width_in), pick_k(cells), fmt)
    return lstm(width_in, cells, pick_k(width_in), pick_k(cells), fmt)


def random_odd_spec(rng, lanes, max_cols, width_in, kind, fmt, proj_fmt):
    """Random layer of any cell count and projection width, which the two engines deal unevenly.

    A part narrower than LANES gets K = 0, and a layer whose input is narrower than LANES is made
    recurrent, so that every row still has a group."""
    def pick_k(limit):
        return lanes * int(rng.integers(1, limit // lanes + 1)) if limit >= lanes else 0

    def odd_count(limit):
        choices = [1, 2, 3, lanes - 1, lanes + 1, 2 * lanes + 1, int(rng.integers(1, 4 * lanes + 1))]
        return max(1, min(limit, int(rng.choice(choices))))

    room = max_cols - width_in
    if width_in < lanes and kind == FC:
        kind = int(rng.choice([LSTM, GRU]))
    if kind == PLSTM:
        cells = max(lanes, odd_count(min(max_cols, 4 * lanes)))
        proj = odd_count(room)
        kx = pick_k(width_in)
        kh = pick_k(proj) if kx == 0 or rng.random() < 0.8 else 0
        if kx + kh == 0:
            return random_odd_spec(rng, lanes, max_cols, width_in, LSTM, fmt, proj_fmt)
        return plstm(width_in, cells, proj, kx, kh, pick_k(cells), fmt, proj_fmt)
    cells = odd_count(room if kind != FC else 4 * lanes)
    if kind == FC:
        return fc(width_in, cells, pick_k(width_in), int(rng.integers(0, 4)), fmt)
    if width_in < lanes:
        cells = max(cells, lanes)
    kx = pick_k(width_in)
    kh = pick_k(cells) if kx == 0 or rng.random() < 0.8 else 0
    if kx + kh == 0:
        kh = lanes
        cells = max(cells, lanes)
    if kind == GRU:
        return gru(width_in, cells, kx, kh, fmt)
    return lstm(width_in, cells, kx, kh, fmt)


def random_model(case, rng, kinds=(LSTM, PLSTM, FC), odd=False):
    lanes, max_cols = case.lanes, case.max_cols
    width_in = lanes * int(rng.integers(1, 5))
    specs = []
    pick_spec = random_odd_spec if odd else random_spec
    for _ in range(int(rng.integers(1, 4))):
        kind = int(rng.choice(kinds))
        spec = pick_spec(rng, lanes, max_cols, width_in, kind, int(rng.integers(0, 2)), int(rng.integers(0, 2)))
        specs.append(spec)
        width_in = widths(spec["type"], spec["H"], spec.get("P", 0))[1]
        if width_in + lanes > max_cols:
            break
    return specs


def case_random_jobs(seed=71, size="pnr", count=12):
    case = Case(size, seed)
    rng = case.rng
    for tenant in (0, 5):
        case.tenant(tenant, jobs_max=count)
    for index in range(count):
        tenant = (0, 5)[index % 2]
        specs = random_model(case, rng)
        model_ptr, layers = case.model(tenant, specs)
        frames = int(rng.choice([1, 2, 3, 64])) if index % 4 else 64 if index % 8 == 0 else 1
        if index % 5 == 3:
            active = 1 << int(rng.integers(0, case.streams))
        else:
            active = random_bits(rng, case.streams) or 1
        regions = case.regions(tenant, layers, frames)
        case.job(tenant, model_ptr, regions, frames, group=index, active=active,
                 reset=random_bits(rng, case.streams))
    return case


def case_refcheck(seed, size, count, odd=False):
    """Random jobs for the model cross-check, including invalid descriptors and bad rows."""
    case = Case(size, seed)
    rng = case.rng
    lanes = case.lanes
    case.tenant(0, jobs_max=count)
    for index in range(count):
        wild = bool(index % 3 == 1)
        kinds = (LSTM, PLSTM, GRU, FC)
        specs = random_model(case, rng, kinds, odd)
        faults = None
        overrides = {}
        mode = index % 10
        if mode == 7:
            layer = int(rng.integers(0, len(specs)))
            rows = specs[layer]["H"] * GATES[specs[layer]["type"]]
            groups = rows * (specs[layer]["kx"] + specs[layer]["kh"]) // lanes
            group = int(rng.integers(0, groups))
            choice = int(rng.integers(0, 3))
            if choice == 0:
                faults = {("gate", layer): {"eor_errors": [group]}}
            elif choice == 1:
                faults = {("gate", layer): {"reserved_errors": [(group, int(rng.integers(0, lanes)))]}}
            else:
                faults = {("gate", layer): {"column_errors": [(group, 63)]}}
        elif mode == 9:
            layer = int(rng.integers(0, len(specs)))
            offset = int(rng.choice([0, 2, 4, 8, 10, 12, 50, 16, 58]))
            value = int(rng.integers(0, 256))
            faults = {("desc", layer): {offset: value}}
        model_ptr, layers = case.model(0, specs, wild=wild, faults=faults)
        frames = int(rng.choice([1, 2, 5, 64])) if index % 7 else 64
        active = random_bits(rng, case.streams) or 1
        reset = random_bits(rng, case.streams)
        if mode == 5:
            key = rng.choice(["frames", "active", "reset", "model_ptr", "input_ptr", "state_ptr"])
            overrides = {"frames": int(rng.choice([0, 65, 255])), "active": (1 << case.streams) if case.streams < 64 and index % 2 else 0,
                         "reset": 1 << (case.streams + int(rng.integers(0, 64 - case.streams))) if case.streams < 64 else 0,
                         "model_ptr": model_ptr + 32, "input_ptr": 1 << 40,
                         "state_ptr": 8}
            overrides = {key: overrides[key]}
        regions = case.regions(0, layers, max(1, min(frames, 64)))
        case.job(0, model_ptr, regions, frames, group=index, active=active, reset=reset, overrides=overrides)
    return case


def job_set(case, tenant, model_ptr, layers, count, frames, first_group=0, batch=0, input_ptr=None):
    """Jobs on their own stream groups, sharing one input region; returns the input pointer."""
    alloc = case.tenants[tenant]["alloc"]
    state, scratch, out = region_sizes(layers, frames)
    if input_ptr is None:
        input_ptr = alloc.take(64 * frames * layers[0]["I"])
        random_columns(case.rng, case.image, input_ptr, frames * layers[0]["I"])
    for index in range(count):
        output_ptr = alloc.take(out)
        state_ptr = alloc.take(state)
        offset = state_ptr
        for layer in layers:
            recurrent, _, cell_records = widths(layer["type"], layer["H"], layer["P"])
            random_columns(case.rng, case.image, offset, recurrent)
            random_cells(case.rng, case.image, offset + 64 * recurrent, cell_records)
            offset += 64 * (recurrent + 2 * cell_records)
        regions = {"input_ptr": input_ptr, "output_ptr": output_ptr, "state_ptr": state_ptr,
                   "scratch_ptr": alloc.take(scratch)}
        case.job(tenant, model_ptr, regions, frames, group=first_group + index, batch=batch,
                 reset=random_bits(case.rng, case.streams))
    return input_ptr


def step_1k():
    """pnr LSTM layer of 128 rows of 16 groups, 64 rows on each engine: 1,024 array cycles a step."""
    return lstm(32, 32, 32, 32)


def step_1056():
    """pnr LSTM layer of 96 rows of 22 groups, 48 rows on each engine: 1,056 array cycles a step."""
    return lstm(64, 24, 64, 24)


def step_2112():
    """pnr LSTM layer of 192 rows of 22 groups, 96 rows on each engine: 2,112 array cycles a step."""
    return lstm(64, 48, 64, 24)


def relocate_gate_weights(case, model_ptr, layers, index, pointer):
    """Point a layer's gate matrix elsewhere and rewrite its descriptor."""
    layers[index]["gate_wptr"] = pointer
    case.image.write(model_ptr + 64 + 128 * index, pack_layer(layers[index]))


def case_isolation(seed=81):
    """Tenants 6 and 11 run while tenant 3 draws every kind of fault, then is reset."""
    case = Case("pnr", seed)
    case.tenant(6)
    model_a, layers_a = case.model(6, [step_1k()])
    job_set(case, 6, model_a, layers_a, 6, 6)
    case.tenant(11)
    model_b, layers_b = case.model(11, [gru(32, 32, 16, 32)])
    job_set(case, 11, model_b, layers_b, 6, 8)

    case.tenant(3, jobs_max=15)
    deny_ptr, deny_layers = case.model(3, [lstm(16, 16, 16, 16)])
    relocate_gate_weights(case, deny_ptr, deny_layers, 0, layers_a[0]["gate_wptr"])
    job_set(case, 3, deny_ptr, deny_layers, 1, 2, first_group=0, batch=1)
    per_row = 32 // case.lanes
    format_ptr, format_layers = case.model(3, [lstm(16, 16, 16, 16)],
                                           faults={("gate", 0): {"eor_errors": [2 * per_row + 1]}})
    job_set(case, 3, format_ptr, format_layers, 1, 2, first_group=1, batch=2)
    model_o, layers_o = case.model(3, [step_1k()])
    job_set(case, 3, model_o, layers_o, 1, 2, first_group=2, batch=3)
    job_set(case, 3, model_o, layers_o, 1, 2, first_group=3, batch=4)
    job_set(case, 3, model_o, layers_o, 2, 32, first_group=4, batch=5)
    job_set(case, 3, model_o, layers_o, 3, 1, first_group=6, batch=6)
    return case


def case_slverr_ordering(seed=82):
    """Tenant 2 runs a long-row job that fails late and a short one; tenant 7 runs throughout."""
    case = Case("pnr", seed)
    case.tenant(2)
    long_ptr, long_layers = case.model(2, [lstm(64, 128, 16, 16)])
    job_set(case, 2, long_ptr, long_layers, 1, 2, first_group=0, batch=0)
    short_ptr, short_layers = case.model(2, [step_1k()])
    job_set(case, 2, short_ptr, short_layers, 1, 4, first_group=1, batch=0)
    job_set(case, 2, short_ptr, short_layers, 1, 2, first_group=2, batch=1)
    case.tenant(7)
    model_u, layers_u = case.model(7, [step_1k()])
    shared = job_set(case, 7, model_u, layers_u, 4, 4, first_group=0, batch=0)
    job_set(case, 7, model_u, layers_u, 4, 4, first_group=4, batch=1, input_ptr=shared)
    return case


def case_cpl_ring_full(seed=83):
    """Tenant 4 posts ten jobs on a four-entry completion ring; tenant 9 runs alongside."""
    case = Case("pnr", seed)
    case.tenant(4, jobs_max=15)
    case.tenants[4]["cring_size"] = 4
    model_c, layers_c = case.model(4, [step_1k()])
    job_set(case, 4, model_c, layers_c, 10, 2)
    case.tenant(9)
    model_d, layers_d = case.model(9, [gru(32, 32, 16, 32)])
    job_set(case, 9, model_d, layers_d, 6, 6)
    return case


def case_fairness(seed=84):
    """Four backlogged tenants, a newcomer, three rejoining tenants and a backlogged one."""
    case = Case("pnr", seed)
    for tenant in range(4):
        case.tenant(tenant)
        model_ptr, layers = case.model(tenant, [step_2112()])
        job_set(case, tenant, model_ptr, layers, 7, 64)
    case.tenant(4)
    model_ptr, layers = case.model(4, [step_2112()])
    job_set(case, 4, model_ptr, layers, 1, 1, batch=1)
    for tenant in (5, 6, 7):
        case.tenant(tenant, jobs_max=3)
        model_ptr, layers = case.model(tenant, [step_2112()])
        shared = job_set(case, tenant, model_ptr, layers, 1, 1, batch=2)
        first = case.jobs[-1]["job"]
        regions = {key: first[key] for key in ("input_ptr", "output_ptr", "state_ptr", "scratch_ptr")}
        for _ in range(2):
            case.job(tenant, model_ptr, regions, 1, group=0, batch=2)
    case.tenant(8)
    model_ptr, layers = case.model(8, [step_2112()])
    job_set(case, 8, model_ptr, layers, 5, 64, batch=3)
    return case


def case_bucket_limit(seed=85):
    """Tenants 1, 2 and 3 backlogged on the same step size, long enough that six jobs of 64
    frames outlast the measurement."""
    case = Case("pnr", seed)
    for tenant in (1, 2, 3):
        case.tenant(tenant)
        model_ptr, layers = case.model(tenant, [step_2112()])
        job_set(case, tenant, model_ptr, layers, 6, 64)
    return case


def case_tenant_ctrl(seed=86):
    """Tenant 0 runs throughout while tenants 5, 10 and 13 are drained, aborted and reset."""
    case = Case("pnr", seed)
    case.tenant(0, jobs_max=15)
    model_ptr, layers = case.model(0, [step_1k()])
    job_set(case, 0, model_ptr, layers, 12, 12)
    case.tenant(5)
    model_ptr, layers = case.model(5, [gru(32, 32, 16, 32)])
    job_set(case, 5, model_ptr, layers, 6, 6, batch=1)
    case.tenant(10)
    model_ptr, layers = case.model(10, [step_1k()])
    job_set(case, 10, model_ptr, layers, 5, 16, batch=2)
    case.tenant(13)
    model_ptr, layers = case.model(13, [step_1k()])
    job_set(case, 13, model_ptr, layers, 2, 24, batch=3)
    job_set(case, 13, model_ptr, layers, 1, 3, first_group=2, batch=4)
    return case


def case_doorbell_regs(seed=87):
    """Six one-step FC jobs of tenant 1, for a four-entry ring that wraps."""
    case = Case("pnr", seed)
    case.tenant(1, jobs_max=7)
    model_ptr, layers = case.model(1, [fc(16, 16, 16, ACT_RELU)])
    job_set(case, 1, model_ptr, layers, 6, 1)
    return case


def case_sixteen_tenants(seed=88):
    """Every tenant runs two jobs on its own model; tenant 9's first job reads weights in tenant 4's window."""
    case = Case("pnr", seed)
    models = {}
    for tenant in range(16):
        case.tenant(tenant)
        models[tenant] = case.model(tenant, [step_1056()])
    deny_ptr, deny_layers = case.model(9, [step_1056()])
    relocate_gate_weights(case, deny_ptr, deny_layers, 0, models[4][1][0]["gate_wptr"])
    for tenant in range(16):
        model_ptr, layers = models[tenant]
        if tenant == 9:
            job_set(case, 9, deny_ptr, deny_layers, 1, 2, first_group=0)
            job_set(case, 9, model_ptr, layers, 1, 2, first_group=1)
        else:
            job_set(case, tenant, model_ptr, layers, 2, 2)
    return case


SMALL_CASES = {
    "multi_layer": case_multi_layer,
    "two_tenants": case_two_tenants,
    "gru": case_gru,
    "int4": case_int4,
    "random_jobs": case_random_jobs,
}

GENERATED_CASES = {
    "block_reset": case_block_reset,
    "isolation": case_isolation,
    "slverr_ordering": case_slverr_ordering,
    "cpl_ring_full": case_cpl_ring_full,
    "fairness": case_fairness,
    "bucket_limit": case_bucket_limit,
    "tenant_ctrl": case_tenant_ctrl,
    "doorbell_regs": case_doorbell_regs,
    "sixteen_tenants": case_sixteen_tenants,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    small = sub.add_parser("cases", help="write the small committed cases")
    small.add_argument("--out", required=True)
    one = sub.add_parser("case", help="write one named case")
    one.add_argument("name", choices=sorted(SMALL_CASES) + sorted(GENERATED_CASES))
    one.add_argument("--out", required=True)
    ref = sub.add_parser("ref_step", help="write the full-size reference step case")
    ref.add_argument("--out", required=True)
    ref.add_argument("--jobs", type=int, default=1)
    ref.add_argument("--name", default="ref_step")
    check = sub.add_parser("refcheck", help="write random cases with integer-model results")
    check.add_argument("--out", required=True)
    check.add_argument("--seed", type=int, default=1)
    check.add_argument("--size", choices=sorted(SIZES), default="pnr")
    check.add_argument("--count", type=int, default=20)
    check.add_argument("--name", default="refcheck")
    check.add_argument("--odd", action="store_true", help="cell counts and projection widths of any size")
    table = sub.add_parser("table", help="print the activation tables")
    args = parser.parse_args()

    if args.command == "cases":
        for name, builder in SMALL_CASES.items():
            builder().save(args.out, name)
    elif args.command == "case":
        builder = SMALL_CASES.get(args.name) or GENERATED_CASES[args.name]
        builder().save(args.out, args.name)
    elif args.command == "ref_step":
        case_ref_step(jobs=args.jobs).save(args.out, args.name)
    elif args.command == "refcheck":
        case_refcheck(args.seed, args.size, args.count, args.odd).save(args.out, args.name, expect=True)
    elif args.command == "table":
        for k in range(129):
            print(k, SIGMOID_TABLE[k], TANH_TABLE[k])
    return 0


if __name__ == "__main__":
    sys.exit(main())
