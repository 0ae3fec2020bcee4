#!/usr/bin/env python3

import argparse
import sys

import numpy as np


def read_dump(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts:
                fields[parts[0]] = [int(value) for value in parts[1:]]
    seq, k, n = fields["shape"]
    factor, shift, gelu, residual, res_scale, res_shift = fields["requant"]
    return {
        "seq": seq,
        "k": k,
        "n": n,
        "factor": factor,
        "shift": shift,
        "gelu": bool(gelu),
        "residual": bool(residual),
        "res_scale": res_scale,
        "res_shift": res_shift,
        "x": np.array(fields["x"], dtype=np.int8).reshape(seq, k),
        "w": np.array(fields["w"], dtype=np.int8).reshape(k, n),
        "bias": fields["bias"],
        "res": np.array(fields["residual"], dtype=np.int64).reshape(seq, n),
        "table": fields["gelu"],
        "y": np.array(fields["y"], dtype=np.int64).reshape(seq, n),
    }


def onnx_session():
    import onnx
    import onnxruntime
    from onnx import TensorProto, helper

    # the activations go in as uint8 with zero point 128, which every
    # onnxruntime build supports for MatMulInteger
    node = helper.make_node("MatMulInteger", ["a", "b", "a_zero"], ["y"])
    graph = helper.make_graph(
        [node],
        "gemm",
        [
            helper.make_tensor_value_info("a", TensorProto.UINT8, ["m", "k"]),
            helper.make_tensor_value_info("b", TensorProto.INT8, ["k", "n"]),
        ],
        [helper.make_tensor_value_info("y", TensorProto.INT32, ["m", "n"])],
        initializer=[helper.make_tensor("a_zero", TensorProto.UINT8, [], [128])],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])


def rhaz(value, shift):
    if shift == 0:
        return value
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def clip(value, low, high):
    return max(low, min(high, value))


def requantize(dump, acc):
    seq, n = acc.shape
    out = np.zeros((seq, n), dtype=np.int64)
    for i in range(seq):
        for j in range(n):
            s = clip(int(acc[i, j]) + dump["bias"][j], -(1 << 31), (1 << 31) - 1)
            q = rhaz(s * dump["factor"], dump["shift"])
            if dump["residual"]:
                q += rhaz(int(dump["res"][i, j]) * dump["res_scale"], dump["res_shift"])
            y = clip(q, -128, 127)
            if dump["gelu"]:
                y = dump["table"][y & 0xFF]
            out[i, j] = y
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dumps", nargs="+")
    args = parser.parse_args()

    try:
        session = onnx_session()
    except Exception as error:  # noqa: BLE001
        print(f"FAIL check_gemm: onnxruntime cannot run: {error}")
        return 1

    failures = 0
    for path in args.dumps:
        dump = read_dump(path)
        acc_numpy = dump["x"].astype(np.int32) @ dump["w"].astype(np.int32)
        a = (dump["x"].astype(np.int16) + 128).astype(np.uint8)
        (acc_onnx,) = session.run(None, {"a": a, "b": dump["w"]})
        if acc_onnx.dtype != np.int32 or not np.array_equal(acc_numpy, acc_onnx):
            print(f"{path}: NumPy and onnxruntime accumulations differ")
            failures += 1
            continue
        want = requantize(dump, acc_numpy)
        bad = np.argwhere(want != dump["y"])
        if len(bad):
            i, j = bad[0]
            print(f"{path}: {len(bad)} of {want.size} outputs differ, first at row {i} column {j}: "
                  f"got {dump['y'][i, j]}, expected {want[i, j]}")
            failures += 1
        else:
            print(f"{path}: {want.size} outputs match ({dump['seq']}x{dump['k']}x{dump['n']})")

    if failures:
        print(f"FAIL check_gemm: {failures} of {len(args.dumps)} GEMMs differ")
        return 1
    print(f"PASS check_gemm: {len(args.dumps)} GEMMs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
