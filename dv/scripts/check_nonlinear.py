#!/usr/bin/env python3

import argparse
import sys

import numpy as np

SOFTMAX_LSB = 2.0
LAYERNORM_LSB = 1.0
REQUIRED_FRACTION = 0.999


def parse(path):
    records = []
    scale = None
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    index = 0
    while index < len(lines):
        head = lines[index]
        if head[0] == "exp_scale":
            scale = float(head[1])
            index += 1
        elif head[0] == "softmax":
            body = {line[0]: np.array([int(v) for v in line[1:]]) for line in lines[index + 1:index + 4]}
            records.append(("softmax", int(head[1]), body))
            index += 4
        elif head[0] == "layernorm":
            body = {line[0]: np.array([int(v) for v in line[1:]]) for line in lines[index + 1:index + 5]}
            records.append(("layernorm", (int(head[1]), int(head[2])), body))
            index += 5
        else:
            raise ValueError(f"unknown record {head[0]}")
    return scale, records


def softmax_reference(scores, valid, scale):
    valid = valid.astype(bool)
    x = scores.astype(np.float64) * scale
    peak = x[valid].max()
    e = np.where(valid, np.exp(x - peak), 0.0)
    return np.minimum(255.0, 256.0 * e / e.sum())


def layernorm_reference(x, gamma, beta, shift):
    x = x.astype(np.float64)
    std = x.std()
    normal = np.zeros_like(x) if std == 0 else (x - x.mean()) / std
    y = normal * gamma * 2.0 ** (31 - shift) + beta
    return np.clip(y, -128.0, 127.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rows")
    parser.add_argument("--only", choices=["softmax", "layernorm"], help="the one kind of row the file must hold")
    args = parser.parse_args()
    scale, records = parse(args.rows)

    kinds = [args.only] if args.only else ["softmax", "layernorm"]
    totals = {kind: [0, 0, 0.0] for kind in kinds}
    for kind, _, body in records:
        if kind not in totals:
            print(f"{kind}: rows of this kind are not expected here")
            return 1
        if kind == "softmax":
            error = np.abs(body["p"] - softmax_reference(body["s"], body["valid"], scale))
            limit = SOFTMAX_LSB
        else:
            _, shift = _
            error = np.abs(body["y"] - layernorm_reference(body["x"], body["gamma"], body["beta"], shift))
            limit = LAYERNORM_LSB
        total = totals[kind]
        total[0] += error.size
        total[1] += int(np.count_nonzero(error > limit + 1e-9))
        total[2] = max(total[2], float(error.max()))

    failed = False
    for kind, (count, outside, worst) in totals.items():
        if count == 0:
            print(f"{kind}: no rows")
            failed = True
            continue
        inside = 1.0 - outside / count
        print(f"{kind}: {count} elements, {outside} outside the bound, {100 * inside:.3f}% inside, "
              f"worst {worst:.3f} LSB")
        if inside < REQUIRED_FRACTION:
            failed = True
    print("FAIL check_nonlinear" if failed else "PASS check_nonlinear")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
