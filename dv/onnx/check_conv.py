#!/usr/bin/env python3

import argparse
import ctypes
import json
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper, numpy_helper

DATA_SEED = 11
MAX_SHIFT = 47
MAX_MULT = 65535

# DRAM placement, spread over the 40-bit space
IFMAP_ADDR = 0x10_0000_0000
WEIGHT_ADDR = 0x20_0000_0040
PARAM_ADDR = 0x30_0000_0000
OUT_ADDR = 0x40_0000_0000

# ARRAY_ROWS, ARRAY_COLS and GLB_BANKS of the full and reduced builds
BUILDS = ((16, 16, 32), (4, 4, 4))


def load_model(path):
    lib = ctypes.CDLL(path)
    u32p = ctypes.POINTER(ctypes.c_uint32)
    lib.bz_model_reset.restype = None
    lib.bz_model_config.argtypes = [ctypes.c_int] * 3
    lib.bz_model_mem_write_block.argtypes = [ctypes.c_uint64, ctypes.c_char_p, ctypes.c_size_t]
    lib.bz_model_mem_read_block.argtypes = [ctypes.c_uint64, ctypes.c_char_p, ctypes.c_size_t]
    lib.bz_model_map_conv.argtypes = [ctypes.c_int] * 12 + [u32p]
    lib.bz_model_map_desc.argtypes = [u32p]
    lib.bz_model_run_desc.argtypes = [u32p, ctypes.c_int, u32p]
    lib.bz_model_acc.argtypes = [ctypes.c_int] * 4
    return lib


def conv_attributes(shape):
    u = shape.get("u", 1)
    return {
        "pads": [shape["pad_top"], shape["pad_left"], shape["pad_bottom"], shape["pad_right"]],
        "strides": [u, u],
        "group": shape["c"] if shape.get("depthwise") else 1,
    }


def conv_integer(x, w, shape, out_shape):
    node = helper.make_node("ConvInteger", ["x", "w", "x_zero_point", "w_zero_point"], ["y"],
                            **conv_attributes(shape))
    graph = helper.make_graph(
        [node], "conv_integer",
        [helper.make_tensor_value_info("x", TensorProto.UINT8, list(x.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT32, out_shape)],
        initializer=[
            numpy_helper.from_array(w, "w"),
            numpy_helper.from_array(np.array(128, dtype=np.uint8), "x_zero_point"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "w_zero_point"),
        ])
    # The input is shifted by 128 into uint8 with zero point 128, which is
    # exact and also pads with the zero point.
    x_shifted = (x.astype(np.int16) + 128).astype(np.uint8)
    return run(graph, {"x": x_shifted})


def qlinear_conv(x, w, bias, x_scale, w_scale, y_scale, shape, out_shape):
    m = w.shape[0]
    node = helper.make_node(
        "QLinearConv",
        ["x", "x_scale", "x_zero_point", "w", "w_scale", "w_zero_point", "y_scale",
         "y_zero_point", "b"], ["y"], **conv_attributes(shape))
    graph = helper.make_graph(
        [node], "qlinear_conv",
        [helper.make_tensor_value_info("x", TensorProto.INT8, list(x.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT8, out_shape)],
        initializer=[
            numpy_helper.from_array(np.array(x_scale, dtype=np.float32), "x_scale"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "x_zero_point"),
            numpy_helper.from_array(w, "w"),
            numpy_helper.from_array(w_scale.astype(np.float32), "w_scale"),
            numpy_helper.from_array(np.zeros(m, dtype=np.int8), "w_zero_point"),
            numpy_helper.from_array(np.array(y_scale, dtype=np.float32), "y_scale"),
            numpy_helper.from_array(np.array(0, dtype=np.int8), "y_zero_point"),
            numpy_helper.from_array(bias, "b"),
        ])
    return run(graph, {"x": x})


def run(graph, feeds, extra_opsets=()):
    model = helper.make_model(graph,
                              opset_imports=[helper.make_opsetid("", 13), *extra_opsets])
    model.ir_version = 8
    onnx.checker.check_model(model)
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    session = onnxruntime.InferenceSession(model.SerializeToString(), options,
                                           providers=["CPUExecutionProvider"])
    return session.run(None, feeds)[0]


def fixed_point(scale):
    """Largest shift up to 47 whose multiplier, rounded half to even, fits 16 bits."""
    for shift in range(MAX_SHIFT, -1, -1):
        mult = int(np.rint(scale * 2.0**shift))
        if mult <= MAX_MULT:
            return mult, shift
    raise ValueError(f"scale {scale} needs a multiplier above {MAX_MULT}")


def pack_ifmap(x):
    """[C][H][W] int8 into the channel-blocked [C4][H][W][4] layout."""
    c, h, w = x.shape
    c4 = -(-c // 4)
    blocked = np.zeros((c4 * 4, h, w), dtype=np.int8)
    blocked[:c] = x
    return blocked.reshape(c4, 4, h, w).transpose(0, 2, 3, 1).copy()


def pack_weights(w, p4, ce):
    """Weight blocks (b, g, r) of p output channels and ce groups, INT8."""
    m, c, r_size, s_size = w.shape
    p = 4 * p4
    c4 = -(-c // 4)
    m4 = -(-m // 4)
    groups = c4 // ce
    blocks = -(-m4 // p4)
    block_words = -(-(p * s_size * ce * 4) // 32)
    image = np.zeros(blocks * groups * r_size * block_words * 32, dtype=np.int8)
    for mo in range(m):
        b, q, lane = mo // p, (mo % p) // 4, mo % 4
        for ci in range(c):
            g, k, channel = (ci // 4) // ce, (ci // 4) % ce, ci % 4
            for r in range(r_size):
                base = 32 * block_words * ((b * groups + g) * r_size + r)
                for s in range(s_size):
                    offset = ((((q * s_size + s) * ce + k) * 4 + channel) * 4 + lane)
                    image[base + offset] = w[mo, ci, r, s]
    return image


def pack_weights_w4(w, p4, ce):
    """Weight blocks (b, g, r) of 4-bit weights, two input channels per byte."""
    m, c, r_size, s_size = w.shape
    p = 4 * p4
    c4 = -(-c // 4)
    m4 = -(-m // 4)
    groups = c4 // ce
    blocks = -(-m4 // p4)
    block_words = -(-(p * s_size * ce * 2) // 32)
    image = np.zeros(blocks * groups * r_size * block_words * 32, dtype=np.uint8)
    for mo in range(m):
        b, q, lane = mo // p, (mo % p) // 4, mo % 4
        for ci in range(c):
            g, k, channel = (ci // 4) // ce, (ci // 4) % ce, ci % 4
            for r in range(r_size):
                base = 32 * block_words * ((b * groups + g) * r_size + r)
                for s in range(s_size):
                    offset = (((q * s_size + s) * ce + k) * 2 + channel // 2) * 4 + lane
                    nibble = int(w[mo, ci, r, s]) & 0xF
                    image[base + offset] |= nibble << (4 * (channel & 1))
    return image


def pack_weights_dw(w):
    """Depthwise blocks (b, r), channel 4 b + l and tap s at byte 4 s + l."""
    m, _, r_size, s_size = w.shape
    block_words = -(-(4 * s_size) // 32)
    m4 = -(-m // 4)
    image = np.zeros(m4 * r_size * block_words * 32, dtype=np.int8)
    for mo in range(m):
        b, lane = mo // 4, mo % 4
        for r in range(r_size):
            base = 32 * block_words * (b * r_size + r)
            for s in range(s_size):
                image[base + 4 * s + lane] = w[mo, 0, r, s]
    return image


def pack_params(bias, mult, shift):
    m4 = -(-len(bias) // 4)
    image = np.zeros(32 * m4, dtype=np.uint8)
    for m in range(len(bias)):
        image[8 * m:8 * m + 4] = np.frombuffer(np.int32(bias[m]).tobytes(), dtype=np.uint8)
        image[8 * m + 4:8 * m + 6] = np.frombuffer(np.uint16(mult[m]).tobytes(), dtype=np.uint8)
        image[8 * m + 6] = shift[m]
    return image


OP_CONV = 0x01
OP_DWCONV = 0x02
FLAG_W4 = 1 << 18


def layer_descriptor(op, flags, shape, n=1):
    """Shape words, dense strides and the DRAM addresses; the mapper adds the rest."""
    c, m, h, w = shape["c"], shape["m"], shape["h"], shape["w"]
    u = shape.get("u", 1)
    e = (h + shape["pad_top"] + shape["pad_bottom"] - shape["r"]) // u + 1
    f = (w + shape["pad_left"] + shape["pad_right"] - shape["s"]) // u + 1
    desc = (ctypes.c_uint32 * 32)()
    desc[0] = op | flags
    desc[1] = c | m << 16
    desc[2] = h | w << 16
    desc[4] = n | shape["r"] << 16 | shape["s"] << 20 | u << 24
    desc[5] = (shape["pad_top"] | shape["pad_bottom"] << 4 | shape["pad_left"] << 8
               | shape["pad_right"] << 12)
    desc[8] = 0x7f80  # clamp -128 to 127
    desc[9] = IFMAP_ADDR & 0xffffffff
    desc[10] = WEIGHT_ADDR & 0xffffffff
    desc[11] = PARAM_ADDR & 0xffffffff
    desc[13] = OUT_ADDR & 0xffffffff
    desc[14] = (IFMAP_ADDR >> 32) | (WEIGHT_ADDR >> 32) << 8 | (PARAM_ADDR >> 32) << 16
    desc[15] = OUT_ADDR >> 32
    desc[16] = 4 * w
    desc[17] = 4 * w * h
    desc[19] = 4 * f
    desc[20] = 4 * f * e
    return desc, e, f


def scales(rng, m, terms, weight_max):
    """Scales that spread the outputs over about +-60, and their fixed-point form."""
    x_scale = np.float32(rng.uniform(0.01, 0.05))
    w_scale = rng.uniform(0.002, 0.02, size=m).astype(np.float32)
    acc_spread = 128.0 * weight_max * np.sqrt(terms) / 3.0
    y_scale = np.float32(x_scale * float(np.mean(w_scale)) * acc_spread / 60.0)
    real = (np.float64(x_scale) * w_scale.astype(np.float64)) / np.float64(y_scale)
    mult, shift = zip(*(fixed_point(v) for v in real))
    return x_scale, w_scale, y_scale, mult, shift


def draw_layer(rng, shape):
    """Random input, weights, bias and scales of one convolution layer."""
    c, m, h, w = shape["c"], shape["m"], shape["h"], shape["w"]
    r_size, s_size = shape["r"], shape["s"]
    depthwise = bool(shape.get("depthwise"))
    weight_max = 8 if shape.get("w4") else 128
    x = rng.integers(-128, 128, size=(1, c, h, w), dtype=np.int8)
    wt = rng.integers(-weight_max, weight_max, size=(m, 1 if depthwise else c, r_size, s_size),
                      dtype=np.int8)
    terms = r_size * s_size * (1 if depthwise else c)
    # Bias within the spread of the sums, so that 4-bit layers do not saturate
    bias_bound = int(min(20000, 128 * weight_max * np.sqrt(terms) / 3))
    bias = rng.integers(-bias_bound, bias_bound, size=m, dtype=np.int32)
    return x, wt, bias, scales(rng, m, terms, weight_max)


def pack_layer_weights(wt, depthwise, w4, p4, ce):
    if depthwise:
        return pack_weights_dw(wt)
    if w4:
        return pack_weights_w4(wt, p4, ce)
    return pack_weights(wt, p4, ce)


def read_output(lib, m, e, f):
    """The model's output tensor as [4 M4][E][F]."""
    m4 = -(-m // 4)
    out_bytes = ctypes.create_string_buffer(4 * f * e * m4)
    lib.bz_model_mem_read_block(OUT_ADDR, out_bytes, len(out_bytes))
    blocked = np.frombuffer(out_bytes.raw, dtype=np.int8).reshape(m4, e, f, 4)
    return blocked.transpose(0, 3, 1, 2).reshape(m4 * 4, e, f)


def folding_text(desc):
    return (f"p4 {desc[6] & 0x7} ce {(desc[6] >> 4) & 0xf} rows {(desc[6] >> 8) & 0x1f:2d} "
            f"cols {(desc[6] >> 16) & 0x1f:2d} tile_h {desc[7] & 0xffff:2d}")


def check_shape(lib, label, shape, rng):
    c, m, h, w = shape["c"], shape["m"], shape["h"], shape["w"]
    r_size, s_size = shape["r"], shape["s"]
    depthwise = bool(shape.get("depthwise"))
    w4 = bool(shape.get("w4"))
    x, wt, bias, (x_scale, w_scale, y_scale, mult, shift) = draw_layer(rng, shape)

    # Descriptor from the mapper
    op = OP_DWCONV if depthwise else OP_CONV
    desc, e, f = layer_descriptor(op, FLAG_W4 if w4 else 0, shape)
    if lib.bz_model_map_desc(desc) != 0:
        print(f"{label}: mapper found no folding")
        return False
    p4, ce = desc[6] & 0x7, (desc[6] >> 4) & 0xf

    # Reference results
    acc_onnx = conv_integer(x, wt, shape, [1, m, e, f])
    y_onnx = qlinear_conv(x, wt, bias, x_scale, w_scale, y_scale, shape, [1, m, e, f])

    # Memory image and run
    weights = pack_layer_weights(wt, depthwise, w4, p4, ce)
    lib.bz_model_reset()
    for addr, image in ((IFMAP_ADDR, pack_ifmap(x[0])), (WEIGHT_ADDR, weights),
                        (PARAM_ADDR, pack_params(bias, mult, shift))):
        data = image.tobytes()
        lib.bz_model_mem_write_block(addr, data, len(data))
    record = (ctypes.c_uint32 * 8)()
    status = lib.bz_model_run_desc(desc, 0, record)
    y_model = read_output(lib, m, e, f)
    acc_model = np.array([[[lib.bz_model_acc(0, mo, y, xo) for xo in range(f)] for y in range(e)]
                          for mo in range(m)], dtype=np.int32)

    # Comparison
    acc_exact = status == 0 and acc_onnx.shape == (1, m, e, f) and np.array_equal(
        acc_model, acc_onnx[0])
    diff = np.abs(y_model[:m].astype(np.int32) - y_onnx[0].astype(np.int32))
    padding_zero = not np.any(y_model[m:])
    worst = int(diff.max())
    ok = acc_exact and worst <= 1 and padding_zero
    print(f"{label}: C {c:2d} M {m:2d} H {h:2d} W {w:2d} R {r_size:2d} S {s_size:2d} "
          f"U {shape.get('u', 1)} pad {shape['pad_top']}{shape['pad_bottom']}"
          f"{shape['pad_left']}{shape['pad_right']} | {folding_text(desc)} | status {status} acc "
          f"{'exact' if acc_exact else 'MISMATCH'} requant max diff {worst} "
          f"({int(np.count_nonzero(diff))} of {diff.size} off by one, "
          f"{int(np.count_nonzero(np.abs(y_onnx.astype(np.int32)) >= 127))} saturated)"
          f"{'' if padding_zero else ' padded channels not zero'} {'ok' if ok else 'BAD'}")
    return ok


def check_shapes(lib, runs, check, what, missing=0):
    """Runs check on every (label, shape, build, seed, extra arguments) and prints the verdict.

    A shape file without shapes is counted in missing, as a failure."""
    failed = missing
    for label, shape, build, seed, *extra in runs:
        rng = np.random.default_rng(seed)
        lib.bz_model_config(*build)
        try:
            good = check(lib, label, shape, rng, *extra)
        except Exception as error:  # a crash of one shape counts as a failure
            print(f"{label}: error {error}")
            good = False
        failed += not good
    if failed:
        print(f"FAIL onnxruntime {what}: {failed} of {len(runs)} shapes")
        return 1
    print(f"PASS onnxruntime {what}: {len(runs)} shapes")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="shared library of the reference model")
    parser.add_argument("--cases", required=True, nargs="+")
    args = parser.parse_args()

    lib = load_model(args.model)
    runs = []
    missing = 0
    for path in args.cases:
        with open(path) as handle:
            shapes = json.load(handle)["shapes"]
        name = path.rsplit("/", 1)[-1].removesuffix(".json")
        if not shapes:
            print(f"{name}: no shapes")
            missing += 1
        # Odd shapes are mapped for the reduced build
        for index, shape in enumerate(shapes):
            runs.append((f"{name} {index:2d} {'full ' if index % 2 == 0 else 'small'}", shape,
                         BUILDS[index % 2], DATA_SEED + index))
    return check_shapes(lib, runs, check_shape, "agreement", missing)


if __name__ == "__main__":
    sys.exit(main())
