#!/usr/bin/env python3
"""RTL outputs of the accuracy stacks against onnxruntime on the dequantized model."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "compress"))

from bnp_compress import FC, GATES, GRU, INT8, LSTM, PLSTM, ACT_NONE, ACT_RELU, ACT_SIGMOID, ACT_TANH, Image, \
    decode_matrix, read_bias, widths  # noqa: E402

import onnx  # noqa: E402
import onnxruntime  # noqa: E402
from onnx import TensorProto, helper, numpy_helper  # noqa: E402

WITHIN = 3
LIMIT = 8
SHARE = 0.999
OPSET = 17
# Gate blocks of the onnx operators, as engine gate indices (LSTM i, f, g, o and GRU r, z, n)
LSTM_ORDER = (0, 3, 1, 2)
GRU_ORDER = (1, 0, 2)


# Dequantized layers from the memory image


def dense_matrix(image, pointer, rows, width_in, width_total, kx, k, lanes, scales, gate_count):
    columns, values = decode_matrix(image, pointer, INT8, rows, kx, k, lanes, (width_in, width_total))
    weights = np.zeros((rows, width_total))
    for row in range(rows):
        gate = row % gate_count
        for entry in range(k):
            part = 0 if entry < kx else 1
            weights[row, columns[row, entry]] += values[row, entry] * scales[gate][part]
    return weights


def float_layer(image, info, lanes):
    kind = info["type"]
    recurrent = widths(kind, info["H"], info["P"])[0]
    gate_count = GATES[kind]
    rows = gate_count * info["H"]
    scales = info["gate_scales"]
    weights = dense_matrix(image, info["gate_wptr"], rows, info["I"], info["I"] + recurrent, info["kx"],
                           info["kx"] + info["kh"], lanes, scales, gate_count)
    bias_x, bias_h = read_bias(image, info["gate_bptr"], rows)
    gate_of_row = np.arange(rows) % gate_count
    unit_x = np.array([scales[gate][0] for gate in gate_of_row]) * info["in_scale"]
    layer = {"info": info, "W": weights[:, :info["I"]], "R": weights[:, info["I"]:], "bx": bias_x * unit_x}
    if recurrent:
        unit_h = np.array([scales[gate][1] for gate in gate_of_row]) * info["rec_scale"]
        layer["bh"] = bias_h * unit_h
    if kind == PLSTM:
        proj_scale = [[info["proj_scale"]]]
        layer["Wp"] = dense_matrix(image, info["proj_wptr"], info["P"], info["H"], info["H"], info["kp"],
                                   info["kp"], lanes, proj_scale, 1)
        proj_bias, _ = read_bias(image, info["proj_bptr"], info["P"])
        layer["bp"] = proj_bias * info["proj_scale"] * info["cell_scale"]
    return layer


def blocks(matrix, gate_count, order):
    return np.concatenate([matrix[gate::gate_count] for gate in order], axis=0)


# Graph of one stack


class Graph:
    def __init__(self):
        self.nodes = []
        self.inits = []
        self.count = 0

    def name(self, hint):
        self.count += 1
        return f"{hint}_{self.count}"

    def const(self, hint, value):
        name = self.name(hint)
        self.inits.append(numpy_helper.from_array(np.asarray(value, dtype=np.float32), name))
        return name

    def ints(self, hint, values):
        name = self.name(hint)
        self.inits.append(numpy_helper.from_array(np.asarray(values, dtype=np.int64), name))
        return name

    def node(self, op, inputs, outputs=1, **attributes):
        names = [self.name(op.lower()) for _ in range(outputs)]
        self.nodes.append(helper.make_node(op, inputs, names, **attributes))
        return names if outputs > 1 else names[0]


def lstm_layer(graph, x, layer, streams):
    cells = layer["info"]["H"]
    w = graph.const("w", blocks(layer["W"], 4, LSTM_ORDER)[None])
    r = graph.const("r", blocks(layer["R"], 4, LSTM_ORDER)[None])
    b = graph.const("b", np.concatenate([blocks(layer["bx"], 4, LSTM_ORDER), blocks(layer["bh"], 4, LSTM_ORDER)])[None])
    y = graph.node("LSTM", [x, w, r, b], hidden_size=cells)
    return graph.node("Squeeze", [y, graph.ints("axes", [1])])


def gru_layer(graph, x, layer, streams):
    cells = layer["info"]["H"]
    w = graph.const("w", blocks(layer["W"], 3, GRU_ORDER)[None])
    r = graph.const("r", blocks(layer["R"], 3, GRU_ORDER)[None])
    b = graph.const("b", np.concatenate([blocks(layer["bx"], 3, GRU_ORDER), blocks(layer["bh"], 3, GRU_ORDER)])[None])
    y = graph.node("GRU", [x, w, r, b], hidden_size=cells, linear_before_reset=1)
    return graph.node("Squeeze", [y, graph.ints("axes", [1])])


def projected_layer(graph, x, layer, streams, frames):
    """The recurrence runs through the projection, so the LSTM operator runs one step at a time on
    [x_t, r_t-1] with the recurrent weights in W and a zero R, and its cell state is carried."""
    info = layer["info"]
    cells, proj = info["H"], info["P"]
    w = graph.const("w", blocks(np.concatenate([layer["W"], layer["R"]], axis=1), 4, LSTM_ORDER)[None])
    r = graph.const("r", np.zeros((1, 4 * cells, cells)))
    b = graph.const("b", np.concatenate([blocks(layer["bx"], 4, LSTM_ORDER), blocks(layer["bh"], 4, LSTM_ORDER)])[None])
    h_zero = graph.const("h0", np.zeros((1, streams, cells)))
    projection = graph.const("wp", layer["Wp"].T)
    proj_bias = graph.const("bp", layer["bp"])
    steps = graph.node("Split", [x, graph.ints("split", [1] * frames)], outputs=frames, axis=0)
    steps = steps if frames > 1 else [steps]
    r_prev = graph.const("r0", np.zeros((1, streams, proj)))
    c_prev = graph.const("c0", np.zeros((1, streams, cells)))
    outputs = []
    for step in steps:
        joined = graph.node("Concat", [step, r_prev], axis=2)
        _, h_t, c_t = graph.node("LSTM", [joined, w, r, b, "", h_zero, c_prev], outputs=3, hidden_size=cells)
        r_prev = graph.node("Add", [graph.node("MatMul", [h_t, projection]), proj_bias])
        c_prev = c_t
        outputs.append(r_prev)
    return graph.node("Concat", outputs, axis=0)


def fc_layer(graph, x, layer):
    w = graph.const("w", layer["W"].T)
    b = graph.const("b", layer["bx"])
    y = graph.node("Add", [graph.node("MatMul", [x, w]), b])
    act = layer["info"]["fc_act"]
    if act == ACT_NONE:
        return y
    return graph.node({ACT_RELU: "Relu", ACT_SIGMOID: "Sigmoid", ACT_TANH: "Tanh"}[act], [y])


def stack_model(layers, frames, streams, features):
    graph = Graph()
    x = "x"
    outputs = []
    for layer in layers:
        kind = layer["info"]["type"]
        if kind == LSTM:
            x = lstm_layer(graph, x, layer, streams)
        elif kind == GRU:
            x = gru_layer(graph, x, layer, streams)
        elif kind == PLSTM:
            x = projected_layer(graph, x, layer, streams, frames)
        else:
            x = fc_layer(graph, x, layer)
        outputs.append(x)
    inputs = [helper.make_tensor_value_info("x", TensorProto.FLOAT, [frames, streams, features])]
    results = [helper.make_tensor_value_info(name, TensorProto.FLOAT,
                                             [frames, streams, widths(layer["info"]["type"], layer["info"]["H"],
                                                                      layer["info"]["P"])[1]])
               for name, layer in zip(outputs, layers)]
    model = helper.make_model(helper.make_graph(graph.nodes, "stack", inputs, results, graph.inits),
                              opset_imports=[helper.make_opsetid("", OPSET)])
    onnx.checker.check_model(model)
    return model, outputs


# RTL results from the image after the run


def read_frames(image, base, frames, width, streams):
    raw = np.frombuffer(image.read(base, 64 * frames * width), dtype=np.int8).astype(np.int64)
    return raw.reshape(frames, width, 64)[:, :, :streams].transpose(0, 2, 1)


def rtl_outputs(image, stack, streams):
    """INT8 outputs of every layer, frames of both jobs in order, as [layer][frame, stream, column]."""
    infos = stack["layers"]
    results = [[] for _ in infos]
    for job in stack["jobs"]:
        frames = job["frames"]
        offset = job["scratch_ptr"]
        for index, info in enumerate(infos):
            out = widths(info["type"], info["H"], info["P"])[1]
            base = job["output_ptr"] if index == len(infos) - 1 else offset
            results[index].append(read_frames(image, base, frames, out, streams))
            offset += 64 * frames * out
    return [np.concatenate(parts, axis=0) for parts in results]


def check_stack(name, stack, initial, final, description):
    streams, lanes = description["streams"], description["lanes"]
    layers = [float_layer(initial, info, lanes) for info in stack["layers"]]
    jobs = stack["jobs"]
    frames = sum(job["frames"] for job in jobs)
    features = stack["layers"][0]["I"]
    x = np.concatenate([read_frames(initial, job["input_ptr"], job["frames"], features, streams) for job in jobs])
    x = (x * description["x_scale"]).astype(np.float32)

    model, outputs = stack_model(layers, frames, streams, features)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    session = onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])
    expected = session.run(outputs, {"x": x})
    got = rtl_outputs(final, stack, streams)

    kinds = {LSTM: "LSTM", PLSTM: "projected LSTM", GRU: "GRU", FC: "FC"}
    all_errors = []
    degenerate = False
    print(f"{name} stack, {frames} frames of {streams} streams")
    print(f"{'layer':>5} {'type':>15} {'outputs':>8} {'<=3 LSB':>9} {'>8 LSB':>7} {'worst':>7} "
          f"{'rms LSB':>8} {'saturated':>10} {'zero':>7}")
    for index, info in enumerate(stack["layers"]):
        scale = info["out_scale"]
        values = got[index]
        errors = np.abs(values * scale - expected[index].reshape(values.shape)) / scale
        all_errors.append(errors.ravel())
        saturated = float(np.mean((values == 127) | (values == -128)))
        zero = float(np.mean(values == 0))
        spread = float(np.sqrt(np.mean(values.astype(np.float64) ** 2)))
        print(f"{index:>5} {kinds[info['type']]:>15} {errors.size:>8} {100 * np.mean(errors <= WITHIN):>8.4f}% "
              f"{int(np.sum(errors > LIMIT)):>7} {errors.max():>7.2f} {spread:>8.1f} {100 * saturated:>9.2f}% "
              f"{100 * zero:>6.2f}%")
        if saturated > 0.05 or zero > 0.10 or spread < 16:
            print(f"  layer {index} outputs are degenerate for this check")
            degenerate = True
    errors = np.concatenate(all_errors)
    share = float(np.mean(errors <= WITHIN))
    beyond = int(np.sum(errors > LIMIT))
    print(f"{name} stack: {100 * share:.4f}% within {WITHIN} LSB, {beyond} beyond {LIMIT} LSB, "
          f"worst {errors.max():.2f} LSB")
    return share >= SHARE and beyond == 0 and not degenerate


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", help="directory with accuracy.mem, accuracy.json and accuracy_final.mem")
    args = parser.parse_args()
    with open(os.path.join(args.run, "accuracy.json")) as handle:
        description = json.load(handle)
    initial = Image.load(os.path.join(args.run, "accuracy.mem"))
    final = Image.load(os.path.join(args.run, "accuracy_final.mem"))
    print(f"onnx {onnx.__version__}, onnxruntime {onnxruntime.__version__}")
    passed = True
    for name, stack in description["stacks"].items():
        passed &= check_stack(name, stack, initial, final, description)
    print("PASS accuracy" if passed else "FAIL accuracy")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
