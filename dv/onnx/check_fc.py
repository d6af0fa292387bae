#!/usr/bin/env python3

import argparse
import ctypes
import json
import sys

import numpy as np
from onnx import TensorProto, helper, numpy_helper

import check_conv
from check_conv import (BUILDS, DATA_SEED, FLAG_W4, IFMAP_ADDR, OUT_ADDR, PARAM_ADDR, WEIGHT_ADDR,
                        check_shapes, fixed_point, folding_text, pack_params, pack_weights,
                        pack_weights_w4, run)

OP_FC = 0x03


def matmul_integer(x, w_t):
    node = helper.make_node("MatMulInteger", ["x", "w", "x_zero_point", "w_zero_point"], ["y"])
    out_shape = list(x.shape[:-1]) + [w_t.shape[-1]]
    graph = helper.make_graph(
        [node], "matmul_integer",
        [helper.make_tensor_value_info("x", TensorProto.INT8, list(x.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT32, out_shape)],
        initializer=[
            numpy_helper.from_array(w_t, "w"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "x_zero_point"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "w_zero_point"),
        ])
    # The input stays int8. With a uint8 input onnxruntime's u8s8 kernel
    # saturates pairs of products to 16 bits and is not exact.
    return run(graph, {"x": x})


def qlinear_matmul(x, w_t, x_scale, w_scale, y_scale):
    out_shape = list(x.shape[:-1]) + [w_t.shape[-1]]
    node = helper.make_node(
        "QLinearMatMul",
        ["x", "x_scale", "x_zero_point", "w", "w_scale", "w_zero_point", "y_scale", "y_zero_point"],
        ["y"])
    graph = helper.make_graph(
        [node], "qlinear_matmul",
        [helper.make_tensor_value_info("x", TensorProto.INT8, list(x.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT8, out_shape)],
        initializer=[
            numpy_helper.from_array(np.array(x_scale, dtype=np.float32), "x_scale"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "x_zero_point"),
            numpy_helper.from_array(w_t, "w"),
            numpy_helper.from_array(np.array(w_scale, dtype=np.float32), "w_scale"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "w_zero_point"),
            numpy_helper.from_array(np.array(y_scale, dtype=np.float32), "y_scale"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "y_zero_point"),
        ])
    return run(graph, {"x": x})


FLAG_WSTREAM = 1 << 21


def pack_fc_weights(wt, p4, ce, w4):
    """Blocks (b, g) of W[M][C] with R = S = 1, built with array indexing."""
    m, c = wt.shape
    p, c4, m4 = 4 * p4, -(-c // 4), -(-m // 4)
    groups, blocks = c4 // ce, -(-m4 // p4)
    block_words = -(-(p * ce * (2 if w4 else 4)) // 32)
    mo, ci = np.meshgrid(np.arange(m), np.arange(c), indexing="ij")
    q, lane = (mo % p) // 4, mo % 4
    k, channel = (ci // 4) % ce, ci % 4
    base = 32 * block_words * ((mo // p) * groups + (ci // 4) // ce)
    image = np.zeros(blocks * groups * block_words * 32, dtype=np.uint8)
    if not w4:
        image[base + ((q * ce + k) * 4 + channel) * 4 + lane] = wt.astype(np.uint8)
        return image.view(np.int8)
    nibbles = (wt.astype(np.uint8) & 0xF) << (4 * (channel & 1))
    np.bitwise_or.at(image, base + ((q * ce + k) * 2 + channel // 2) * 4 + lane,
                     nibbles.astype(np.uint8))
    return image
RESID_ADDR = 0x50_0000_0000


def check_shape(lib, label, shape, rng):
    c, m, products, rows = shape["c"], shape["m"], shape["batch"], shape["n"]
    w4 = bool(shape["w4"])
    weight_max = 8 if w4 else 128
    c4, m4 = -(-c // 4), -(-m // 4)

    # Tensors of every product and one scale for the layer, as QLinearMatMul has no bias
    x = rng.integers(-128, 128, size=(products, rows, c), dtype=np.int8)
    wt = rng.integers(-weight_max, weight_max, size=(products, m, c), dtype=np.int8)
    x_scale = np.float32(rng.uniform(0.01, 0.05))
    w_scale = np.float32(rng.uniform(0.002, 0.02))
    y_scale = np.float32(x_scale * w_scale * 128.0 * weight_max * np.sqrt(c) / 3.0 / 60.0)
    real = np.float64(x_scale) * np.float64(w_scale) / np.float64(y_scale)
    mult, shift = fixed_point(float(real))

    # Descriptor: positions with a gap on some layers, products apart by the
    # matrix strides, and row and group strides that FC must ignore
    gap = int(rng.integers(0, 3)) * 4
    if_batch, out_batch = 4 * c4 + gap, 4 * m4 + gap
    desc = (ctypes.c_uint32 * 32)()
    desc[0] = OP_FC | (FLAG_W4 if w4 else 0) | (FLAG_WSTREAM if shape["wstream"] else 0)
    desc[1] = c | m << 16
    desc[2] = 1 | 1 << 16
    desc[4] = rows | 1 << 16 | 1 << 20 | 1 << 24
    desc[7] = shape["tile_w"] << 16
    desc[8] = 0x7f80 | (products - 1) << 16
    desc[9] = IFMAP_ADDR & 0xffffffff
    desc[10] = WEIGHT_ADDR & 0xffffffff
    desc[11] = PARAM_ADDR & 0xffffffff
    desc[13] = OUT_ADDR & 0xffffffff
    desc[14] = (IFMAP_ADDR >> 32) | (WEIGHT_ADDR >> 32) << 8 | (PARAM_ADDR >> 32) << 16
    desc[15] = OUT_ADDR >> 32
    desc[16], desc[17], desc[18] = 12, 36, if_batch
    desc[19], desc[20], desc[21] = 20, 44, out_batch
    if lib.bz_model_map_desc(desc) != 0:
        print(f"{label}: mapper found no folding")
        return False
    p4, ce = desc[6] & 0x7, (desc[6] >> 4) & 0xf
    weights = [pack_fc_weights(wt[b], p4, ce, w4) for b in range(products)]
    reference = pack_weights_w4 if w4 else pack_weights
    if products * m * c <= 4096 and not np.array_equal(
            weights[0].view(np.uint8), reference(wt[0].reshape(m, c, 1, 1), p4, ce).view(np.uint8)):
        print(f"{label}: FC weight packing differs from the convolution packing")
        return False
    if_mat = if_batch * rows + 32
    weight_mat = -(-len(weights[0]) // 32) * 32 + 64
    out_mat = out_batch * rows + 96
    desc[29], desc[30], desc[31] = if_mat, weight_mat, out_mat

    # onnxruntime on [B][N][C] and [B][C][M], or 2-D for a single product
    w_t = np.ascontiguousarray(np.transpose(wt, (0, 2, 1)))
    x_in, w_in = (x, w_t) if products > 1 else (x[0], w_t[0])
    acc_onnx = matmul_integer(x_in, w_in).reshape(products, rows, m)
    y_onnx = qlinear_matmul(x_in, w_in, x_scale, w_scale, y_scale).reshape(products, rows, m)

    # Memory image and run
    lib.bz_model_reset()
    for b in range(products):
        for n in range(rows):
            entry = np.zeros(4 * c4, dtype=np.int8)
            entry[:c] = x[b, n]
            data = entry.tobytes()
            lib.bz_model_mem_write_block(IFMAP_ADDR + b * if_mat + n * if_batch, data, len(data))
        data = weights[b].tobytes()
        lib.bz_model_mem_write_block(WEIGHT_ADDR + b * weight_mat, data, len(data))
    data = pack_params(np.zeros(m, dtype=np.int32), [mult] * m, [shift] * m).tobytes()
    lib.bz_model_mem_write_block(PARAM_ADDR, data, len(data))
    record = (ctypes.c_uint32 * 8)()
    status = lib.bz_model_run_desc(desc, 0, record)
    y_all = np.zeros((products, rows, 4 * m4), dtype=np.int8)
    for b in range(products):
        for n in range(rows):
            out_bytes = ctypes.create_string_buffer(4 * m4)
            lib.bz_model_mem_read_block(OUT_ADDR + b * out_mat + n * out_batch, out_bytes,
                                        len(out_bytes))
            y_all[b, n] = np.frombuffer(out_bytes.raw, dtype=np.int8)
    y_model = y_all[:, :, :m]
    acc_model = np.array([[[lib.bz_model_acc(b * rows + n, mo, 0, 0) for mo in range(m)]
                           for n in range(rows)] for b in range(products)], dtype=np.int32)

    # Comparison
    acc_exact = status == 0 and np.array_equal(acc_model, acc_onnx)
    diff = np.abs(y_model.astype(np.int32) - y_onnx.astype(np.int32))
    worst = int(diff.max())
    padding_zero = not np.any(y_all[:, :, m:])
    ok = acc_exact and worst <= 1 and padding_zero
    stream = "stream" if desc[0] & FLAG_WSTREAM else "resident"
    print(f"{label}: C {c:3d} M {m:3d} B {products} N {rows:2d}{' w4' if w4 else '   '} | "
          f"{folding_text(desc)} tile_w {desc[7] >> 16:2d} {stream:8s} | status {status} acc "
          f"{'exact' if acc_exact else 'MISMATCH'} requant max diff {worst} "
          f"{'' if padding_zero else 'padded channels not zero '}{'ok' if ok else 'BAD'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="shared library of the reference model")
    parser.add_argument("--cases", required=True, help="shapes alternating full and reduced build")
    parser.add_argument("--directed", help="shapes for the full build only")
    args = parser.parse_args()

    lib = check_conv.load_model(args.model)
    runs = []
    with open(args.cases) as handle:
        for index, shape in enumerate(json.load(handle)["shapes"]):
            runs.append((f"fc {index:2d} {'full ' if index % 2 == 0 else 'small'}", shape,
                         BUILDS[index % 2], DATA_SEED + index))
    if args.directed:
        with open(args.directed) as handle:
            for index, shape in enumerate(json.load(handle)["shapes"]):
                runs.append((f"fc directed {index} full", shape, BUILDS[0], DATA_SEED + 100 + index))
    return check_shapes(lib, runs, check_shape, "matrix multiply agreement", 0 if runs else 1)


if __name__ == "__main__":
    sys.exit(main())
