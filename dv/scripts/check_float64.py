#!/usr/bin/env python3
"""Independent float64 check of every job dumped by the testbench."""

import glob
import os
import sys

import ml_dtypes
import numpy as np

U = 2.0**-24
FP32_MAX = float(np.finfo(np.float32).max)
FP32_OVERFLOW = 2.0**128 * (1 - 2.0**-25)
OUT_BYTES = {0: 4, 1: 4, 2: 2, 3: 1, 4: 1}
INPUT_TYPES = {1: ml_dtypes.float8_e4m3fn, 2: ml_dtypes.float8_e5m2, 3: ml_dtypes.float4_e2m1fn}


def load(path):
    regions = {}
    words = None
    name = None
    chunks = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "desc":
                words = [int(w, 16) for w in parts[1:17]]
            elif parts[0] == "region":
                if name:
                    regions[name] = (base, bytes.fromhex("".join(chunks)))
                name, base, chunks = parts[1], int(parts[2], 16), []
            else:
                chunks.append(parts[0])
    if name:
        regions[name] = (base, bytes.fromhex("".join(chunks)))
    return words, {key: np.frombuffer(value[1], dtype=np.uint8) for key, value in regions.items()}


def fields(words):
    control = words[0]
    return dict(
        in_format=control & 7, out_format=(control >> 4) & 7, transpose_a=(control >> 8) & 1,
        transpose_b=(control >> 9) & 1, relu=(control >> 10) & 1, c_input=(control >> 11) & 1,
        column_scale=(control >> 12) & 1, bias=(control >> 13) & 1, m=words[1] & 0xFFFF,
        n=words[1] >> 16, k=words[2] & 0xFFFF, a_stride=words[4], b_stride=words[8],
        c_stride=words[9])


def codes(data, rows, columns, stride, transposed, mxfp4):
    """Element codes of a rows x columns operand stored as the descriptor says."""
    row_index, column_index = np.meshgrid(np.arange(rows), np.arange(columns), indexing="ij")
    memory_row, position = (column_index, row_index) if transposed else (row_index, column_index)
    if not mxfp4:
        return data[memory_row * stride + position]
    packed = data[memory_row * stride + position // 2]
    return np.where(position % 2 == 1, packed >> 4, packed & 0xF).astype(np.uint8)


def decode(element_codes, in_format):
    if in_format == 0:
        return element_codes.view(np.int8).astype(np.float64)
    return element_codes.view(INPUT_TYPES[in_format]).astype(np.float64)


def read_c(data, job):
    size = OUT_BYTES[job["out_format"]]
    rows = np.arange(job["m"])[:, None] * job["c_stride"]
    columns = np.arange(job["n"])[None, :] * size
    offsets = rows + columns
    raw = np.zeros((job["m"], job["n"]), dtype=np.uint32)
    for i in range(size):
        raw |= data[offsets + i].astype(np.uint32) << (8 * i)
    return raw


def c_values(raw, out_format):
    if out_format == 0:
        return raw.view(np.float32).astype(np.float64)
    if out_format == 1:
        return raw.view(np.int32).astype(np.float64)
    if out_format == 2:
        return (raw << 16).view(np.float32).astype(np.float64)
    if out_format == 3:
        return raw.astype(np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return raw.astype(np.uint8).view(np.int8).astype(np.float64)


def half_ulp(values, out_format):
    magnitude = np.maximum(np.abs(values), 1e-300)
    if out_format in (1, 4):
        return np.full(values.shape, 0.5)
    if out_format == 0:
        bits, smallest = 24, 2.0**-149
    elif out_format == 2:
        bits, smallest = 8, 2.0**-133
    else:
        bits, smallest = 4, 2.0**-9
    exponent = np.floor(np.log2(magnitude))
    return np.maximum(2.0 ** (exponent - bits), smallest / 2)


def group_sums(job, a, b, a_codes, b_codes, regions):
    """Exact scaled group sums in float64 with their NaN and infinity flags."""
    m, n, k = job["m"], job["n"], job["k"]
    groups = (k + 31) // 32
    fmt = job["in_format"]
    finite_a = np.where(np.isfinite(a), a, 0.0)
    finite_b = np.where(np.isfinite(b), b, 0.0)
    sums = np.zeros((groups, m, n))
    magnitudes = np.zeros((groups, m, n))
    nan = np.zeros((groups, m, n), dtype=bool)
    pos_inf = np.zeros((groups, m, n), dtype=bool)
    neg_inf = np.zeros((groups, m, n), dtype=bool)
    truncation = np.zeros((groups, m, n))
    for g in range(groups):
        lo, hi = 32 * g, min(k, 32 * g + 32)
        ga, gb = a[:, lo:hi], b[lo:hi, :]
        fa, fb = finite_a[:, lo:hi], finite_b[lo:hi, :]
        scale = np.ones((m, n))
        scale_nan = np.zeros((m, n), dtype=bool)
        if fmt == 3:
            sa = regions["SA"][g * m:(g + 1) * m].astype(np.int64)
            sb = regions["SB"][g * n:(g + 1) * n].astype(np.int64)
            scale = np.ldexp(1.0, (sa[:, None] - 127) + (sb[None, :] - 127))
            scale_nan = (sa[:, None] == 255) | (sb[None, :] == 255)
        one_a = lambda mask: mask.astype(np.int64)
        a_nan, b_nan = np.isnan(ga), np.isnan(gb)
        a_inf, b_inf = np.isinf(ga), np.isinf(gb)
        a_zero, b_zero = ga == 0, gb == 0
        a_pos, b_pos = (ga > 0), (gb > 0)
        a_neg, b_neg = (ga < 0), (gb < 0)
        nan[g] = (a_nan.any(axis=1)[:, None] | b_nan.any(axis=0)[None, :] | scale_nan |
                  ((one_a(a_inf) @ one_a(b_zero)) > 0) | ((one_a(a_zero) @ one_a(b_inf)) > 0))
        pos_inf[g] = ((one_a(a_inf & a_pos) @ one_a(b_pos)) + (one_a(a_pos) @ one_a(b_inf & b_pos)) +
                      (one_a(a_inf & a_neg) @ one_a(b_neg)) + (one_a(a_neg) @ one_a(b_inf & b_neg))) > 0
        neg_inf[g] = ((one_a(a_inf & a_pos) @ one_a(b_neg)) + (one_a(a_pos) @ one_a(b_inf & b_neg)) +
                      (one_a(a_inf & a_neg) @ one_a(b_pos)) + (one_a(a_neg) @ one_a(b_inf & b_pos))) > 0
        sums[g] = (fa @ fb) * scale
        magnitudes[g] = (np.abs(fa) @ np.abs(fb)) * scale
        if fmt == 2:
            truncation[g] = 32 * 2.0**-16 * scale
    return sums, magnitudes, nan, pos_inf, neg_inf, truncation


def fp32_overflow(value, error):
    """Each FP32 step of the epilogue overflows to infinity."""
    with np.errstate(invalid="ignore"):
        over = np.isfinite(value) & (np.abs(value) - error >= FP32_OVERFLOW)
    return np.where(over, np.copysign(np.inf, value), value)


def check_job(path):
    words, regions = load(path)
    if "COUT" not in regions:
        return None
    job = fields(words)
    m, n, k = job["m"], job["n"], job["k"]
    fmt, out = job["in_format"], job["out_format"]
    mxfp4 = fmt == 3
    a_codes = codes(regions["A"], m, k, job["a_stride"], job["transpose_a"], mxfp4)
    b_codes = codes(regions["B"], k, n, job["b_stride"], job["transpose_b"], mxfp4)
    a = decode(a_codes, fmt)
    b = decode(b_codes, fmt)
    raw = read_c(regions["COUT"], job)
    actual = c_values(raw, out)

    integer_path = fmt == 0
    if integer_path:
        exact = a_codes.view(np.int8).astype(np.int64) @ b_codes.view(np.int8).astype(np.int64)
        value = exact.astype(np.float64)
        error = np.zeros((m, n))
        nan = np.zeros((m, n), dtype=bool)
    else:
        sums, magnitudes, group_nan, pos_inf, neg_inf, truncation = group_sums(
            job, a, b, a_codes, b_codes, regions)
        groups = sums.shape[0]
        overflow = np.abs(sums) >= FP32_OVERFLOW
        pos_inf |= overflow & (sums > 0)
        neg_inf |= overflow & (sums < 0)
        group_nan |= pos_inf & neg_inf
        nan = group_nan.any(axis=0) | (pos_inf.any(axis=0) & neg_inf.any(axis=0))
        finite = np.where(pos_inf | neg_inf | group_nan, 0.0, sums)
        value = finite.sum(axis=0)
        value = np.where(pos_inf.any(axis=0), np.inf, value)
        value = np.where(neg_inf.any(axis=0), -np.inf, value)
        value = np.where(nan, np.nan, value)
        total = np.where(pos_inf | neg_inf | group_nan, 0.0, magnitudes).sum(axis=0)
        error = (groups * U * total * (1 + U)**groups + groups * 2.0**-149 +
                 truncation.sum(axis=0) + total * 2.0**-50)

    # epilogue, carrying the error bound through each rounding
    is_float = not (integer_path and not job["column_scale"] and not job["bias"] and out in (1, 4))
    if integer_path and is_float:
        error = np.abs(value) * U
    column = np.arange(n)
    if job["column_scale"]:
        scale = regions["CS"].view(np.float32).astype(np.float64)[column][None, :]
        value = value * scale
        error = error * np.abs(scale) + (np.abs(value) + error) * U + 2.0**-149
        value = fp32_overflow(value, error)
    if job["bias"]:
        bias = regions["BIAS"].view(np.float32).astype(np.float64)[column][None, :]
        value = value + bias
        error = error + (np.abs(value) + error) * U + 2.0**-149
        value = fp32_overflow(value, error)
    if job["c_input"]:
        c_in = c_values(read_c(regions["CIN"], job), out)
        if is_float:
            if out == 1:
                error = error + np.abs(c_in) * U
            value = value + c_in
            error = error + (np.abs(value) + error) * U + 2.0**-149
            value = fp32_overflow(value, error)
        else:
            value = np.clip(value + c_in, -2.0**31, 2.0**31 - 1)
    if job["relu"]:
        value = np.where(value < 0, 0.0, value)
    nan = np.isnan(value)

    limits = {0: FP32_MAX, 1: 2.0**31, 2: FP32_MAX, 3: 448.0, 4: 128.0}
    tolerance = error + (half_ulp(np.nan_to_num(value, posinf=FP32_MAX, neginf=-FP32_MAX), out)
                         if is_float else 0.0)
    expected = np.clip(np.nan_to_num(value, nan=0.0, posinf=np.inf, neginf=-np.inf),
                       -np.inf, np.inf)
    if out == 1:
        expected = np.clip(expected, -2.0**31, 2.0**31 - 1)
    elif out == 3:
        expected = np.clip(expected, -448.0, 448.0)
    elif out == 4:
        expected = np.clip(expected, -128.0, 127.0)

    failures = np.zeros((m, n), dtype=bool)
    nan_codes = {0: 0x7FC00000, 1: 0, 2: 0x7FC0, 3: 0x7F, 4: 0}
    failures |= nan & (raw != nan_codes[out])
    big = np.abs(value) + error >= limits[out] * (1 - 2.0**-8)
    with np.errstate(invalid="ignore"):
        difference = np.abs(actual - expected)
        difference = np.where(np.isinf(expected) & (actual == expected), 0.0, difference)
    finite_fail = ~nan & ~(difference <= tolerance)
    if out in (0, 2):
        overflow_ok = big & np.isinf(actual) & (np.sign(actual) == np.sign(value))
        finite_fail &= ~overflow_ok
    if integer_path and not is_float:
        finite_fail = actual != expected
    failures |= finite_fail
    count = int(failures.sum())
    if count:
        rows, columns = np.nonzero(failures)
        for row, col in list(zip(rows, columns))[:5]:
            print(f"MISMATCH {os.path.basename(path)} C({row}, {col}) = {actual[row, col]!r} "
                  f"(raw {raw[row, col]:#x}), float64 {value[row, col]!r} +- {tolerance[row, col] if np.ndim(tolerance) else tolerance!r}")
    return count


def f32(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def bits32(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def saturate_int(value, low, high):
    if np.isnan(value):
        return 0
    return int(min(max(np.rint(np.float64(value)), low), high))


def vector_expected(parts):
    """What NumPy and ml-dtypes give for one line of model_vectors.txt."""
    kind = parts[0]
    if kind in ("add", "mul"):
        a, b = f32(int(parts[1], 16)), f32(int(parts[2], 16))
        result = a + b if kind == "add" else a * b
        return 0x7FC00000 if np.isnan(result) else bits32(result), int(parts[3], 16)
    if kind == "round":
        sign, magnitude, exponent = int(parts[1]), int(parts[2], 16), int(parts[3])
        value = np.float32(np.ldexp(float(magnitude), exponent) * (-1 if sign else 1))
        if magnitude == 0:
            value = np.float32(-0.0 if sign else 0.0)
        return bits32(value), int(parts[4], 16)
    value = f32(int(parts[1], 16))
    actual = int(parts[2], 16)
    if kind == "int32":
        return saturate_int(value, -2**31, 2**31 - 1) & 0xFFFFFFFF, actual
    if kind == "int8":
        return saturate_int(value, -128, 127) & 0xFFFFFFFF, actual
    if kind == "bf16":
        if np.isnan(value):
            return 0x7FC0, actual
        return int(np.array([value]).astype(ml_dtypes.bfloat16).view(np.uint16)[0]), actual
    if kind == "e4m3":
        if np.isnan(value):
            return 0x7F, actual
        if abs(float(value)) >= 464.0:
            return (0x80 if value < 0 else 0) | 0x7E, actual
        return int(np.array([value]).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)[0]), actual
    if kind == "from_int":
        integer = np.array([int(parts[1], 16)], dtype=np.uint32).view(np.int32)
        return bits32(integer.astype(np.float32)[0]), actual
    raise ValueError(kind)


def check_vectors(path):
    failed = 0
    total = 0
    with open(path) as f, np.errstate(all="ignore"):
        for line in f:
            parts = line.split()
            expected, actual = vector_expected(parts)
            total += 1
            if expected != actual:
                failed += 1
                if failed <= 10:
                    print(f"MISMATCH model {line.strip()}: expected {expected:#x}")
    print(f"model vectors: {total} checked, {failed} mismatches")
    return failed


def main():
    directory = sys.argv[1] if len(sys.argv) > 1 else "."
    files = sorted(glob.glob(os.path.join(directory, "job_*.txt")))
    checked = 0
    failed = 0
    vectors = os.path.join(directory, "model_vectors.txt")
    if os.path.exists(vectors):
        failed += check_vectors(vectors) > 0
    for path in files:
        result = check_job(path)
        if result is None:
            continue
        checked += 1
        failed += result > 0
    print(f"float64 check: {checked} jobs, {failed} with mismatches")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
