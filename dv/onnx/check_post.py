#!/usr/bin/env python3

import argparse
import ctypes
import json
import sys

import numpy as np
from onnx import TensorProto, helper, numpy_helper

import check_conv
from check_conv import (BUILDS, DATA_SEED, FLAG_W4, IFMAP_ADDR, OP_CONV, OP_DWCONV, PARAM_ADDR,
                        WEIGHT_ADDR, check_shapes, draw_layer, folding_text, layer_descriptor,
                        pack_ifmap, pack_layer_weights, pack_params, qlinear_conv, read_output, run)

FLAG_RESIDUAL = 1 << 19
FLAG_POOL = 1 << 20
RESID_ADDR = 0x50_0000_0000


def pooled_shape(y, shape):
    window, stride, pad = shape["pool_window"], shape["pool_stride"], shape["pool_pad"]
    n, m, e, f = y.shape
    return [n, m, (e + 2 * pad - window) // stride + 1, (f + 2 * pad - window) // stride + 1]


def max_pool(y, shape):
    window, stride, pad = shape["pool_window"], shape["pool_stride"], shape["pool_pad"]
    node = helper.make_node("MaxPool", ["y"], ["z"], kernel_shape=[window, window],
                            strides=[stride, stride], pads=[pad] * 4)
    graph = helper.make_graph(
        [node], "max_pool",
        [helper.make_tensor_value_info("y", TensorProto.INT8, list(y.shape))],
        [helper.make_tensor_value_info("z", TensorProto.INT8, pooled_shape(y, shape))])
    return run(graph, {"y": y})


def average_pool(y, shape):
    window, stride, pad = shape["pool_window"], shape["pool_stride"], shape["pool_pad"]
    node = helper.make_node("AveragePool", ["y"], ["z"], kernel_shape=[window, window],
                            strides=[stride, stride], pads=[pad] * 4, count_include_pad=0)
    y_float = y.astype(np.float32)
    graph = helper.make_graph(
        [node], "average_pool",
        [helper.make_tensor_value_info("y", TensorProto.FLOAT, list(y.shape))],
        [helper.make_tensor_value_info("z", TensorProto.FLOAT, pooled_shape(y, shape))])
    return run(graph, {"y": y_float})


def qlinear_add(a, b):
    unit = numpy_helper.from_array(np.array(1.0, dtype=np.float32), "unit")
    zero = numpy_helper.from_array(np.array(0, dtype=np.int8), "zero")
    inputs = ["a", "unit", "zero", "b", "unit", "zero", "unit", "zero"]
    node = helper.make_node("QLinearAdd", inputs, ["c"], domain="com.microsoft")
    graph = helper.make_graph(
        [node], "qlinear_add",
        [helper.make_tensor_value_info("a", TensorProto.INT8, list(a.shape)),
         helper.make_tensor_value_info("b", TensorProto.INT8, list(b.shape))],
        [helper.make_tensor_value_info("c", TensorProto.INT8, list(a.shape))],
        initializer=[unit, zero])
    return run(graph, {"a": a, "b": b}, [helper.make_opsetid("com.microsoft", 1)])


def pool_reference(y, shape):
    """Pooling written from the specification, on [M][E][F] INT8 values."""
    window, stride, pad = shape["pool_window"], shape["pool_stride"], shape["pool_pad"]
    m, e, f = y.shape
    ep = (e + 2 * pad - window) // stride + 1
    fp = (f + 2 * pad - window) // stride + 1
    out = np.zeros((m, ep, fp), dtype=np.int32)
    for i in range(ep):
        for x in range(fp):
            rows = slice(max(0, i * stride - pad), min(e, i * stride - pad + window))
            cols = slice(max(0, x * stride - pad), min(f, x * stride - pad + window))
            block = y[:, rows, cols].astype(np.int64).reshape(m, -1)
            if shape["pool_avg"]:
                count = block.shape[1]
                total = block.sum(axis=1)
                quotient = total // count
                twice_rem = 2 * (total - quotient * count)
                up = (twice_rem > count) | ((twice_rem == count) & (quotient % 2 == 1))
                out[:, i, x] = quotient + up
            else:
                out[:, i, x] = block.max(axis=1)
    return out


def check_shape(lib, label, shape, rng, kind):
    c, m, h, w = shape["c"], shape["m"], shape["h"], shape["w"]
    r_size, s_size = shape["r"], shape["s"]
    depthwise = bool(shape.get("depthwise"))
    w4 = bool(shape.get("w4"))
    x, wt, bias, (x_scale, w_scale, y_scale, mult, shift) = draw_layer(rng, shape)

    # Descriptor from the mapper
    flags = (FLAG_W4 if w4 else 0) | (FLAG_POOL if kind == "pool" else FLAG_RESIDUAL)
    desc, e, f = layer_descriptor(OP_DWCONV if depthwise else OP_CONV, flags, shape)
    if kind == "pool":
        desc[5] |= (shape["pool_window"] << 16 | shape["pool_stride"] << 20
                    | shape["pool_pad"] << 22 | shape["pool_avg"] << 23)
        window, stride, pad = shape["pool_window"], shape["pool_stride"], shape["pool_pad"]
        out_e = (e + 2 * pad - window) // stride + 1
        out_f = (f + 2 * pad - window) // stride + 1
        desc[19] = 4 * out_f
        desc[20] = 4 * out_f * out_e
    else:
        out_e, out_f = e, f
        desc[12] = RESID_ADDR & 0xffffffff
        desc[14] |= (RESID_ADDR >> 32) << 24
    if lib.bz_model_map_desc(desc) != 0:
        print(f"{label}: mapper found no folding")
        return False
    p4, ce = desc[6] & 0x7, (desc[6] >> 4) & 0xf

    # Reference chain
    y_onnx = qlinear_conv(x, wt, bias, x_scale, w_scale, y_scale, shape, [1, m, e, f])
    m4 = -(-m // 4)
    if kind == "pool":
        reference = (max_pool(y_onnx, shape) if not shape["pool_avg"] else average_pool(
            y_onnx, shape))[0]
    else:
        residual = rng.integers(-128, 128, size=(1, m, e, f), dtype=np.int8)
        reference = qlinear_add(y_onnx, residual)[0]

    # Memory image and run
    weights = pack_layer_weights(wt, depthwise, w4, p4, ce)
    lib.bz_model_reset()
    images = [(IFMAP_ADDR, pack_ifmap(x[0])), (WEIGHT_ADDR, weights),
              (PARAM_ADDR, pack_params(bias, mult, shift))]
    if kind == "residual":
        images.append((RESID_ADDR, pack_ifmap(residual[0])))
    for addr, image in images:
        data = image.tobytes()
        lib.bz_model_mem_write_block(addr, data, len(data))
    record = (ctypes.c_uint32 * 8)()
    status = lib.bz_model_run_desc(desc, 0, record)
    y_model = read_output(lib, m, out_e, out_f)

    # Pooling against an independent implementation on the model's own sums
    exact = True
    if kind == "pool":
        pre = np.array([[[
            min(max(lib.bz_model_requant(lib.bz_model_acc(0, mo, y, xo), int(bias[mo]),
                                         int(mult[mo]), int(shift[mo])), -128), 127)
            for xo in range(f)] for y in range(e)] for mo in range(m)], dtype=np.int8)
        exact = np.array_equal(pool_reference(pre, shape), y_model[:m].astype(np.int32))

    # Comparison
    diff = np.abs(y_model[:m].astype(np.float64) - reference.astype(np.float64))
    worst = float(diff.max())
    padding_zero = not np.any(y_model[m:m4 * 4])
    ok = status == 0 and reference.shape == (m, out_e, out_f) and worst <= 1.0 and exact \
        and padding_zero
    what = (f"{'avg' if shape['pool_avg'] else 'max'} {shape['pool_window']}x"
            f"{shape['pool_window']} s{shape['pool_stride']} p{shape['pool_pad']}"
            if kind == "pool" else "residual add")
    print(f"{label}: C {c:2d} M {m:2d} H {h:2d} W {w:2d} R {r_size:2d} S {s_size:2d} "
          f"U {shape['u']} {'dw ' if depthwise else ''}{'w4 ' if w4 else ''}{what} -> "
          f"{out_e}x{out_f} | {folding_text(desc)} | status {status} max diff {worst:.2f}"
          f"{'' if exact else ' POOLING MISMATCH'}{'' if padding_zero else ' padded channels'}"
          f" {'ok' if ok else 'BAD'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="shared library of the reference model")
    parser.add_argument("--pool", required=True, help="shape file of pooled layers")
    parser.add_argument("--residual", required=True, help="shape file of residual layers")
    args = parser.parse_args()

    lib = check_conv.load_model(args.model)
    lib.bz_model_requant.argtypes = [ctypes.c_int] * 4
    runs = []
    missing = 0
    for kind, path in (("pool", args.pool), ("residual", args.residual)):
        with open(path) as handle:
            shapes = json.load(handle)["shapes"]
        if not shapes:
            print(f"{path}: no shapes")
            missing += 1
        for index, shape in enumerate(shapes):
            runs.append((f"{kind:8s} {index:2d} {'full ' if index % 2 == 0 else 'small'}", shape,
                         BUILDS[index % 2], DATA_SEED + index, kind))
    return check_shapes(lib, runs, check_shape, "pooling and residual agreement", missing)


if __name__ == "__main__":
    sys.exit(main())
