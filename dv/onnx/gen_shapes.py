#!/usr/bin/env python3

import argparse
import json
import random

SEED = 1
COUNT = 20


def shape(rng):
    r = rng.randint(1, 5)
    s = r if rng.random() < 0.7 else rng.randint(1, 5)
    pad_r = rng.randint(0, 1) if r > 1 else 0
    pad_s = rng.randint(0, 1) if s > 1 else 0
    m = rng.randint(1, 24)
    while m % 4 == 0:
        m = rng.randint(1, 24)
    return {
        "c": rng.choice([1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 13, 16, 19, 24]),
        "m": m,
        "h": rng.randint(max(1, r - 2 * pad_r), 14),
        "w": rng.randint(max(1, s - 2 * pad_s), 14),
        "r": r,
        "s": s,
        "pad_top": pad_r,
        "pad_bottom": pad_r,
        "pad_left": pad_s,
        "pad_right": pad_s,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    args = parser.parse_args()
    rng = random.Random(SEED)
    cases = {
        "generated_by": "dv/onnx/gen_shapes.py",
        "seed": SEED,
        "shapes": [shape(rng) for _ in range(COUNT)],
    }
    with open(args.output, "w") as handle:
        json.dump(cases, handle, indent=1)
        handle.write("\n")


if __name__ == "__main__":
    main()
