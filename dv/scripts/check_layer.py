#!/usr/bin/env python3

import argparse
import math
import os
import sys
import time

import numpy as np

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def rhaz(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    # the rounding bit is added after the shift, so that no sum can overflow
    size = np.abs(value)
    magnitude = (size >> np.int64(shift)) + ((size >> np.int64(shift - 1)) & 1)
    return np.where(value < 0, -magnitude, magnitude)


def sat8(value):
    return np.clip(value, -128, 127)


def requantize(acc, bias, factor, shift, gelu=None, residual=None, res_scale=0, res_shift=0):
    s = np.clip(acc.astype(np.int64) + bias, INT32_MIN, INT32_MAX)
    q = rhaz(s * np.int64(factor), shift)
    if residual is not None:
        q = q + rhaz(residual.astype(np.int64) * np.int64(res_scale), res_shift)
    y = sat8(q)
    if gelu is not None:
        y = gelu[(y & 0xFF).astype(np.intp)].astype(np.int64)
    return y


def matmul(a, b):
    return np.matmul(a.astype(np.int32), b.astype(np.int32))


def softmax(scores, valid, table):
    x = np.where(valid[None, :], scores, -128)
    peak = x.max(axis=1, keepdims=True)
    e = np.where(valid[None, :], table[(peak - x).astype(np.intp)].astype(np.int64), 0)
    total = e.sum(axis=1, keepdims=True)
    recip = np.where(total > 0, (1 << 24) // np.maximum(total, 1), 0)
    return np.minimum(255, (e * recip + (1 << 15)) >> 16)


def inverse_root(variance):
    if variance == 0:
        return 0
    return math.isqrt((1 << 62) // variance)


def layernorm(x, gamma, beta, shift):
    hidden = x.shape[1]
    x = x.astype(np.int64)
    s1 = x.sum(axis=1)
    s2 = (x * x).sum(axis=1)
    variance = hidden * s2 - s1 * s1
    r = np.array([inverse_root(int(v)) for v in variance], dtype=np.int64)
    z = (hidden * x - s1[:, None]) * r[:, None]
    return sat8(rhaz(z * gamma.astype(np.int64)[None, :], shift) + beta.astype(np.int64)[None, :])


class Layer:
    def __init__(self, folder):
        self.folder = folder
        self.gemms = {}
        with open(os.path.join(folder, "layer.txt")) as handle:
            for line in handle:
                parts = line.split()
                if parts[0] == "shape":
                    self.seq, self.hidden, self.heads, self.ffn = map(int, parts[1:])
                elif parts[0] == "gemm":
                    k, n, factor, shift, gelu, residual, res_scale, res_shift = map(int, parts[2:])
                    self.gemms[parts[1]] = {
                        "w": self.array(f"w_{parts[1]}", np.int8).reshape(k, n),
                        "bias": self.array(f"bias_{parts[1]}", np.int32).astype(np.int64),
                        "factor": factor,
                        "shift": shift,
                        "gelu": bool(gelu),
                        "residual": bool(residual),
                        "res_scale": res_scale,
                        "res_shift": res_shift,
                    }
                elif parts[0] == "qk":
                    self.qk = (int(parts[1]), int(parts[2]))
                elif parts[0] == "av":
                    self.av = (int(parts[1]), int(parts[2]))
                elif parts[0] == "norm":
                    self.norm_shifts = (int(parts[1]), int(parts[2]))
        self.x = self.array("x", np.int8).reshape(self.seq, self.hidden)
        self.valid = self.array("valid", np.uint8).astype(bool)
        self.gelu = self.array("gelu", np.int8).astype(np.int64)
        self.exp = self.array("exp", np.uint8).astype(np.int64)
        self.gamma = (self.array("gamma1", np.int8), self.array("gamma2", np.int8))
        self.beta = (self.array("beta1", np.int8), self.array("beta2", np.int8))
        self.y = self.array("y", np.int8).reshape(self.seq, self.hidden).astype(np.int64)

    def array(self, name, dtype):
        return np.fromfile(os.path.join(self.folder, f"{name}.bin"), dtype=dtype)

    def gemm(self, name, x, residual=None):
        g = self.gemms[name]
        return requantize(matmul(x, g["w"]), g["bias"], g["factor"], g["shift"],
                          gelu=self.gelu if g["gelu"] else None,
                          residual=residual if g["residual"] else None,
                          res_scale=g["res_scale"], res_shift=g["res_shift"])

    def compute(self):
        dh = self.hidden // self.heads
        q = self.gemm("q", self.x)
        k = self.gemm("k", self.x)
        v = self.gemm("v", self.x)
        attn = np.zeros((self.seq, self.hidden), dtype=np.int64)
        for head in range(self.heads):
            columns = slice(head * dh, (head + 1) * dh)
            scores = requantize(matmul(q[:, columns], k[:, columns].T), 0, *self.qk)
            probs = softmax(scores, self.valid, self.exp)
            attn[:, columns] = requantize(matmul(probs, v[:, columns]), 0, *self.av)
        proj = self.gemm("out", attn, residual=self.x)
        norm1 = layernorm(proj, self.gamma[0], self.beta[0], self.norm_shifts[0])
        hidden = self.gemm("up", norm1)
        out = self.gemm("down", hidden, residual=norm1)
        return layernorm(out, self.gamma[1], self.beta[1], self.norm_shifts[1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()

    failures = 0
    for folder in args.folders:
        start = time.monotonic()
        try:
            layer = Layer(folder)
        except (OSError, ValueError, KeyError, AttributeError) as error:
            print(f"{folder}: cannot read the dump: {error}")
            failures += 1
            continue
        want = layer.compute()
        bad = np.argwhere(want != layer.y)
        shape = f"L {layer.seq}, hidden {layer.hidden}, {layer.heads} heads, feed-forward {layer.ffn}"
        if len(bad):
            i, j = bad[0]
            print(f"{folder} ({shape}): {len(bad)} of {want.size} outputs differ, first at row {i} column {j}: "
                  f"model {layer.y[i, j]}, NumPy {want[i, j]}")
            failures += 1
        else:
            print(f"{folder} ({shape}): {want.size} outputs match, {time.monotonic() - start:.1f} s")

    if failures:
        print(f"FAIL check_layer: {failures} of {len(args.folders)} layers differ")
        return 1
    print(f"PASS check_layer: {len(args.folders)} layers")
    return 0


if __name__ == "__main__":
    sys.exit(main())
