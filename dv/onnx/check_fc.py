#!/usr/bin/env python3

import argparse
import ctypes
import json
import sys

import numpy as np
from onnx import TensorProto, helper, numpy_helper

import check_conv
from check_conv import (BUILDS, DATA_SEED, FLAG_W4, IFMAP_ADDR, OUT_ADDR, PARAM_ADDR, WEIGHT_ADDR,
                        fixed_point, folding_text, pack_params, pack_weights, pack_weights_w4, run)

OP_FC = 0x03


def matmul_integer(x, w_t):
    node = helper.make_node("MatMulInteger", ["x", "w", "x_zero_point", "w_zero_point"], ["y"])
    out_shape = list(x.shape[:-1]) + [w_t.shape[1]]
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
    out_shape = list(x.shape[:-1]) + [w_t.shape[1]]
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


def check_shape(lib, label, shape, rng):
    c, m, batch, rows = shape["c"], shape["m"], shape["batch"], shape["n"]
    n = batch * rows
    w4 = bool(shape["w4"])
    weight_max = 8 if w4 else 128
    c4, m4 = -(-c // 4), -(-m // 4)

    # Tensors and one scale for the layer, as QLinearMatMul has no bias
    x = rng.integers(-128, 128, size=(batch, rows, c), dtype=np.int8)
    wt = rng.integers(-weight_max, weight_max, size=(m, c), dtype=np.int8)
    x_scale = np.float32(rng.uniform(0.01, 0.05))
    w_scale = np.float32(rng.uniform(0.002, 0.02))
    y_scale = np.float32(x_scale * w_scale * 128.0 * weight_max * np.sqrt(c) / 3.0 / 60.0)
    real = np.float64(x_scale) * np.float64(w_scale) / np.float64(y_scale)
    mult, shift = fixed_point(float(real))

    # Descriptor: [N][C] input and [N][M] output, dense
    desc = (ctypes.c_uint32 * 32)()
    desc[0] = OP_FC | (FLAG_W4 if w4 else 0)
    desc[1] = c | m << 16
    desc[2] = 1 | 1 << 16
    desc[4] = n | 1 << 16 | 1 << 20 | 1 << 24
    desc[8] = 0x7f80
    desc[9] = IFMAP_ADDR & 0xffffffff
    desc[10] = WEIGHT_ADDR & 0xffffffff
    desc[11] = PARAM_ADDR & 0xffffffff
    desc[13] = OUT_ADDR & 0xffffffff
    desc[14] = (IFMAP_ADDR >> 32) | (WEIGHT_ADDR >> 32) << 8 | (PARAM_ADDR >> 32) << 16
    desc[15] = OUT_ADDR >> 32
    desc[16], desc[17], desc[18] = 4, 4, 4 * c4
    desc[19], desc[20], desc[21] = 4, 4, 4 * m4
    if lib.bz_model_map_desc(desc) != 0:
        print(f"{label}: mapper found no folding")
        return False
    p4, ce = desc[6] & 0x7, (desc[6] >> 4) & 0xf

    # Reference results on [batch][rows][C] inputs
    w_t = np.ascontiguousarray(wt.T)
    acc_onnx = matmul_integer(x, w_t)
    y_onnx = qlinear_matmul(x, w_t, x_scale, w_scale, y_scale)

    # Memory image and run
    x_image = np.zeros((n, c4 * 4), dtype=np.int8)
    x_image[:, :c] = x.reshape(n, c)
    w4d = wt.reshape(m, c, 1, 1)
    weights = pack_weights_w4(w4d, p4, ce) if w4 else pack_weights(w4d, p4, ce)
    params = pack_params(np.zeros(m, dtype=np.int32), [mult] * m, [shift] * m)
    lib.bz_model_reset()
    for addr, image in ((IFMAP_ADDR, x_image), (WEIGHT_ADDR, weights), (PARAM_ADDR, params)):
        data = image.tobytes()
        lib.bz_model_mem_write_block(addr, data, len(data))
    record = (ctypes.c_uint32 * 8)()
    status = lib.bz_model_run_desc(desc, 0, record)
    out_bytes = ctypes.create_string_buffer(n * m4 * 4)
    lib.bz_model_mem_read_block(OUT_ADDR, out_bytes, len(out_bytes))
    y_all = np.frombuffer(out_bytes.raw, dtype=np.int8).reshape(n, m4 * 4)
    y_model = y_all[:, :m].reshape(batch, rows, m)
    acc_model = np.array([[lib.bz_model_acc(row, mo, 0, 0) for mo in range(m)] for row in range(n)],
                         dtype=np.int32).reshape(batch, rows, m)

    # Comparison
    acc_exact = status == 0 and acc_onnx.shape == (batch, rows, m) and np.array_equal(
        acc_model, acc_onnx)
    diff = np.abs(y_model.astype(np.int32) - y_onnx.astype(np.int32))
    worst = int(diff.max())
    padding_zero = not np.any(y_all[:, m:])
    ok = acc_exact and worst <= 1 and padding_zero
    print(f"{label}: C {c:2d} M {m:2d} batch {batch} x {rows:2d} rows{' w4' if w4 else ''} | "
          f"{folding_text(desc)} tile_w {desc[7] >> 16:2d} | status {status} acc "
          f"{'exact' if acc_exact else 'MISMATCH'} requant max diff {worst} "
          f"{'' if padding_zero else 'padded channels not zero '}{'ok' if ok else 'BAD'}")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="shared library of the reference model")
    parser.add_argument("--cases", required=True)
    args = parser.parse_args()

    lib = check_conv.load_model(args.model)
    with open(args.cases) as handle:
        shapes = json.load(handle)["shapes"]
    failed = 0 if shapes else 1
    for index, shape in enumerate(shapes):
        rng = np.random.default_rng(DATA_SEED + index)
        lib.bz_model_config(*BUILDS[index % 2])
        label = f"fc {index:2d} {'full ' if index % 2 == 0 else 'small'}"
        try:
            good = check_shape(lib, label, shape, rng)
        except Exception as error:  # a crash of one shape counts as a failure
            print(f"{label}: error {error}")
            good = False
        failed += not good
    if failed:
        print(f"FAIL onnxruntime matrix multiply agreement: {failed} of {len(shapes)} shapes")
        return 1
    print(f"PASS onnxruntime matrix multiply agreement: {len(shapes)} shapes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
