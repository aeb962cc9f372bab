#!/usr/bin/env python3
"""Float64 check of every attention job the testbench dumped, within the bound of
Attention engine interface, Error bound for the float64 check."""

import bisect
import glob
import os
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

FP32_OVERFLOW = 2.0**128 * (1 - 2.0**-25)
BF16_OVERFLOW = 2.0**128 * (1 - 2.0**-9)
KV_TYPES = {0: ml_dtypes.bfloat16, 1: ml_dtypes.float8_e4m3fn, 2: ml_dtypes.float8_e5m2}
# mantissa bits and bias of BF16, E4M3 and E5M2
KV_LAYOUT = {0: (7, 127), 1: (3, 7), 2: (2, 15)}
FP32_NAN = 0x7FC00000
FP32_NEG_INF = 0xFF800000


class Memory:
    """Dumped regions, looked up by address."""

    def __init__(self, regions):
        self.bases = sorted(regions)
        self.regions = regions

    def read(self, addr, count):
        index = bisect.bisect_right(self.bases, addr) - 1
        if index < 0:
            raise KeyError(f"no dumped bytes at {addr:#x}")
        base = self.bases[index]
        data = self.regions[base]
        if addr + count > base + len(data):
            raise KeyError(f"no dumped bytes at {addr:#x}+{count}")
        return data[addr - base:addr - base + count]


def load(path):
    words = None
    regions = {"in": {}, "out": {}}
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "desc":
                words = [int(w, 16) for w in parts[1:33]]
            elif parts[0] == "region":
                kind, base, count = parts[1], int(parts[2], 16), int(parts[3])
                data = bytes.fromhex(parts[4]) if count else b""
                if len(data) != count:
                    raise ValueError(f"{path}: region at {base:#x} holds {len(data)} of {count} bytes")
                regions[kind][base] = data
    return words, Memory(regions["in"]), Memory(regions["out"])


def address(words, low):
    return words[low] | (words[low + 1] & 0xFFFF) << 32


def fields(words):
    control, shape = words[0], words[1]
    job = dict(
        kv_format=control & 3, out_bf16=(control >> 4) & 1, partial=(control >> 5) & 1,
        causal=(control >> 6) & 1, append=(control >> 7) & 1, heads=shape & 0x1F,
        tokens=(shape >> 8) & 0x1F, dim=64 << ((shape >> 16) & 3), page=16 << ((shape >> 20) & 7),
        lseq=words[2] & 0xFFFFF, start=words[3] & 0xFFFFF, length=words[4] & 0xFFFFF,
        scale=np.array([words[5]], dtype=np.uint32).view(np.float32)[0].astype(np.float64),
        v_scale=np.array([words[6]], dtype=np.uint32).view(np.float32)[0].astype(np.float64),
        table=address(words, 8), k_base=address(words, 10), v_base=address(words, 12),
        page_stride=words[14], token_stride=words[15], q_base=address(words, 16),
        q_head_stride=words[18], q_token_stride=words[19], o_base=address(words, 20),
        o_head_stride=words[22], o_token_stride=words[23], stats=address(words, 24),
        new_k=address(words, 26), new_v=address(words, 28), new_stride=words[30])
    job["rows"] = job["heads"] * job["tokens"]
    job["element_bytes"] = 2 if job["kv_format"] == 0 else 1
    return job


def row_codes(memory, addr, dim, element_bytes):
    data = memory.read(addr, dim * element_bytes)
    return np.frombuffer(data, dtype=np.uint16 if element_bytes == 2 else np.uint8).copy()


def decode(codes, kv_format):
    return codes.view(KV_TYPES[kv_format]).astype(np.float64)


def block_exponent(codes, kv_format, axis):
    """x = X - bias, X the largest effective exponent of the finite nonzero elements."""
    mantissa, bias = KV_LAYOUT[kv_format]
    codes = codes.astype(np.int64)
    field = (codes >> mantissa) & ((1 << (7 - mantissa if kv_format else 8)) - 1)
    fraction = codes & ((1 << mantissa) - 1)
    if kv_format == 1:
        special = (field == 15) & (fraction == 7)
    else:
        special = field == (255 if kv_format == 0 else 31)
    finite_nonzero = ~special & ((field != 0) | (fraction != 0))
    effective = np.where(finite_nonzero, np.maximum(field, 1), 1)
    return effective.max(axis=axis) - bias


def overflow(values, limit):
    with np.errstate(invalid="ignore"):
        over = np.isfinite(values) & (np.abs(values) >= limit)
    return np.where(over, np.copysign(np.inf, values), values)


def read_inputs(job, memory):
    """Q, K and V codes of the slice, found through the block table."""
    dim, rows, length = job["dim"], job["rows"], job["length"]
    q_codes = np.zeros((rows, dim), dtype=np.uint16)
    for r in range(rows):
        tau, g = divmod(r, job["heads"])
        addr = job["q_base"] + g * job["q_head_stride"] + tau * job["q_token_stride"]
        q_codes[r] = row_codes(memory, addr, dim, 2)
    dtype = np.uint16 if job["element_bytes"] == 2 else np.uint8
    k_codes = np.zeros((length, dim), dtype=dtype)
    v_codes = np.zeros((length, dim), dtype=dtype)
    first_appended = job["lseq"] - job["tokens"] if job["append"] else None
    for i in range(length):
        t = job["start"] + i
        if first_appended is not None and t >= first_appended:
            offset = (t - first_appended) * job["new_stride"]
            k_addr, v_addr = job["new_k"] + offset, job["new_v"] + offset
        else:
            page = int.from_bytes(memory.read(job["table"] + 4 * (t // job["page"]), 4), "little")
            offset = page * job["page_stride"] + (t % job["page"]) * job["token_stride"]
            k_addr, v_addr = job["k_base"] + offset, job["v_base"] + offset
        k_codes[i] = row_codes(memory, k_addr, dim, job["element_bytes"])
        v_codes[i] = row_codes(memory, v_addr, dim, job["element_bytes"])
    return q_codes, k_codes, v_codes


def read_outputs(job, memory):
    dim, rows = job["dim"], job["rows"]
    size = 2 if job["out_bf16"] else 4
    raw = np.zeros((rows, dim), dtype=np.uint32)
    for r in range(rows):
        tau, g = divmod(r, job["heads"])
        addr = job["o_base"] + g * job["o_head_stride"] + tau * job["o_token_stride"]
        raw[r] = np.frombuffer(memory.read(addr, dim * size),
                               dtype=np.uint16 if size == 2 else np.uint32)
    values = ((raw << 16) if job["out_bf16"] else raw).astype(np.uint32).view(np.float32)
    stats = None
    if job["partial"]:
        stats = np.frombuffer(memory.read(job["stats"], 8 * rows), dtype=np.uint32).reshape(rows, 2)
    return raw, values.astype(np.float64), stats


worst = [0.0]
counts = {"finite rows": 0, "NaN rows": 0, "unseen rows": 0, "rows left to the bit-exact check": 0,
          "infinite elements": 0, "NaN elements": 0, "elements that may overflow": 0, "subnormal elements": 0}


def evaluate(job, q_codes, k_codes, v_codes, rises_floor=False):
    """Float64 result, bound and classes of every row, as dictionaries; with
    rises_floor, k of the bound is the number of blocks the row sees."""
    dim, rows, length = job["dim"], job["rows"], job["length"]
    start, kv_format = job["start"], job["kv_format"]
    q = decode(q_codes, 0)
    k = decode(k_codes, kv_format)
    v = decode(v_codes, kv_format)
    xq = block_exponent(q_codes, 0, 1)
    xk = block_exponent(k_codes, kv_format, 1)
    blocks = (length + 15) // 16
    block_of = np.arange(length) // 16
    xv = np.stack([block_exponent(v_codes[16 * b:16 * b + 16], kv_format, 0) for b in range(blocks)])
    xv_max = xv.max(axis=0)

    positions = start + np.arange(length)
    tau = np.arange(rows) // job["heads"]
    visible = np.ones((rows, length), dtype=bool)
    if job["causal"]:
        visible = positions[None, :] <= (job["lseq"] - job["tokens"] + tau)[:, None]

    scale, v_scale = job["scale"], job["v_scale"]
    v_finite = np.where(np.isfinite(v), v, 0.0)
    results = []
    with np.errstate(all="ignore"):
        for r in range(rows):
            seen = visible[r]
            s1 = overflow((q[r][None, :] * k).sum(axis=1), FP32_OVERFLOW)
            s = overflow(s1 * scale, FP32_OVERFLOW)
            if not seen.any():
                results.append(dict(kind="unseen"))
                continue
            sv = s[seen]
            # a score whose block floating point error reaches across the
            # FP32 limit may overflow in either evaluation, so its row's class
            # is left to the bit-exact check
            inputs_finite = np.isfinite(q[r]).all() & np.isfinite(k).all(axis=1)
            exact = np.where(inputs_finite[:, None], q[r][None, :] * np.where(np.isfinite(k), k, 0.0),
                             0.0).sum(axis=1)
            error1 = (np.abs(q[r]).sum() * np.exp2(xk - 14.0) +
                      np.where(np.isfinite(k), np.abs(k), 0.0).sum(axis=1) * np.exp2(xq[r] - 14.0))
            reach1 = np.abs(exact) + error1
            reach = np.abs(exact * scale) + abs(scale) * error1
            straddle = seen & inputs_finite & (((reach1 >= FP32_OVERFLOW) &
                                                (np.abs(exact) - error1 < FP32_OVERFLOW)) |
                                               ((reach >= FP32_OVERFLOW) &
                                                (np.abs(exact * scale) - abs(scale) * error1 <
                                                 FP32_OVERFLOW)))
            if straddle.any() and not np.isnan(sv).any():
                results.append(dict(kind="undecided"))
                continue
            if np.isnan(sv).any() or (sv == np.inf).any() or (sv == -np.inf).all():
                results.append(dict(kind="nan"))
                continue

            # float64 evaluation with the same visible positions
            finite = seen & np.isfinite(s)
            m64 = s[finite].max()
            weight = np.where(finite, np.exp2(np.where(finite, s - m64, 0.0)), 0.0)
            l64 = weight.sum()
            numerator = weight @ v_finite
            nan = (seen[:, None] & np.isnan(v)).any(axis=0)
            nan |= ((seen & (s == -np.inf))[:, None] & np.isinf(v)).any(axis=0)
            pos_inf = (finite[:, None] & (v == np.inf)).any(axis=0)
            neg_inf = (finite[:, None] & (v == -np.inf)).any(axis=0)
            nan |= pos_inf & neg_inf
            numerator = np.where(pos_inf, np.inf, np.where(neg_inf, -np.inf, numerator))
            numerator = np.where(nan, np.nan, numerator)
            o64 = v_scale * numerator / l64

            # score error, visible blocks, rises of the running maximum, and
            # the largest running sum of weighted |v| that any accumulator
            # or block sum can hold
            qa, ka = np.abs(q[r]), np.abs(k)
            spread = np.abs(scale) * (qa.sum() * np.exp2(xk - 14.0) + ka.sum(axis=1) * np.exp2(xq[r] - 14.0))
            sigma = spread[finite].max() + 2.0**-22 * np.abs(s[finite]).max() + 2.0**-20
            n = seen.sum()
            first_block = block_of[seen].min()
            seen_blocks = len(set(block_of[seen]))
            running = -np.inf
            rises = 0
            held = np.zeros(dim)
            largest = np.zeros(dim)
            for b in range(first_block, blocks):
                in_block = finite & (block_of == b)
                top = s[in_block].max() if in_block.any() else -np.inf
                if b != first_block and top > running:
                    rises += 1
                if top > running and running > -np.inf:
                    held = held * np.exp2(running - top)
                running = max(running, top)
                if in_block.any():
                    held = held + np.exp2(s[in_block] - running) @ np.abs(v_finite[in_block])
                largest = np.maximum(largest, held)
            if rises_floor:
                rises = seen_blocks
            v_max = np.where(seen[:, None] & np.isfinite(v), np.abs(v), 0.0).max(axis=0)
            rounding = 1 + 3 * seen_blocks * 2.0**-24
            reach = largest * np.exp2(2 * sigma) * rounding + 2.0**-14 * n * v_max
            reach = np.fmin(reach, rounding * (finite[:, None] * np.abs(v_finite)).sum(axis=0))
            bound = (abs(v_scale) * v_max * (2 * sigma + 2.0**-12 * n / l64 + 2.0**-14 * (1 + rises)) +
                     abs(v_scale) * np.exp2(xv_max - 13.0) + 2.0**-21 * np.abs(o64) +
                     2.0**-149 * (2 * seen_blocks * abs(v_scale) + l64 * v_max + 1))
            if job["out_bf16"]:
                bound = bound + 2.0**-8 * np.abs(o64) + 2.0**-134
            results.append(dict(kind="finite", o64=o64, bound=bound, sigma=sigma, m64=m64,
                                reach=reach, l64=l64))
    return results


def compare_row(job, result, raw_row, value, reach_limit, fail, r):
    """Classes first, then the bound on finite elements, of one row."""
    bf16 = job["out_bf16"]
    limit = BF16_OVERFLOW if bf16 else FP32_OVERFLOW
    o64, bound = result["o64"], result["bound"]
    nan_code = 0x7FC0 if bf16 else FP32_NAN
    with np.errstate(all="ignore"):
        # an accumulator or block sum that may overflow may leave any
        # infinity or NaN, and a result near the limit may round to infinity
        acc_overflow = ~np.isnan(o64) & (result["reach"] >= FP32_OVERFLOW)
        if job["partial"]:
            near_limit = np.isfinite(o64) & (abs(job["v_scale"]) * result["reach"] >= FP32_OVERFLOW)
        else:
            near_limit = np.isfinite(o64) & (np.abs(o64) + bound >= limit)
        free = acc_overflow & (np.isinf(value) | np.isnan(value))
        counts["elements that may overflow"] += int((acc_overflow | near_limit).sum())
        counts["subnormal elements"] += int((np.isfinite(value) & (value != 0) &
                                             (np.abs(value) < 2.0**-126)).sum())
        expected_nan = np.isnan(o64)
        wrong = expected_nan & (raw_row != nan_code)
        wrong |= ~expected_nan & np.isnan(value) & ~free
        expected_inf = np.isinf(o64)
        wrong |= expected_inf & (value != o64) & ~free
        finite_expected = np.isfinite(o64)
        inf_ok = near_limit & np.isinf(value) & (np.sign(value) == np.sign(o64))
        wrong |= finite_expected & np.isinf(value) & ~inf_ok & ~free
        compared = finite_expected & np.isfinite(value)
        if compared.any():
            worst[0] = max(worst[0], float((np.abs(value - o64)[compared] / bound[compared]).max()))
        wrong |= compared & ~(np.abs(value - o64) <= reach_limit * bound)
    for d in np.nonzero(wrong)[0][:3]:
        fail(f"O({r}, {d}) = {value[d]!r} (raw {raw_row[d]:#x}), float64 {o64[d]!r} +- {reach_limit * bound[d]!r}")
    if wrong.sum() > 3:
        fail(f"row {r}: {wrong.sum()} elements outside the bound or of the wrong class")


def check_job(path):
    words, inputs, outputs = load(path)
    if not outputs.bases:
        return None
    job = fields(words)
    name = os.path.basename(path)
    q_codes, k_codes, v_codes = read_inputs(job, inputs)
    raw, actual, stats = read_outputs(job, outputs)
    bf16 = job["out_bf16"]
    failures = []

    def fail(message):
        failures.append(message)

    for r, result in enumerate(evaluate(job, q_codes, k_codes, v_codes)):
        if result["kind"] == "unseen":
            counts["unseen rows"] += 1
            if np.any(raw[r] != 0):
                fail(f"row {r} sees no position and O is not +0")
            if stats is not None and (stats[r, 0] != FP32_NEG_INF or stats[r, 1] != 0):
                fail(f"row {r} sees no position and its statistics are {stats[r, 0]:#x} {stats[r, 1]:#x}")
            continue
        if result["kind"] == "undecided":
            counts["rows left to the bit-exact check"] += 1
            continue
        if result["kind"] == "nan":
            counts["NaN rows"] += 1
            nan_code = 0x7FC0 if bf16 else FP32_NAN
            if np.any(raw[r] != nan_code):
                fail(f"row {r} is NaN and O holds {raw[r][raw[r] != nan_code][0]:#x}")
            if stats is not None and (stats[r, 0] != FP32_NAN or stats[r, 1] != FP32_NAN):
                fail(f"row {r} is NaN and its statistics are {stats[r, 0]:#x} {stats[r, 1]:#x}")
            continue
        counts["finite rows"] += 1
        counts["infinite elements"] += int(np.isinf(result["o64"]).sum())
        counts["NaN elements"] += int(np.isnan(result["o64"]).sum())
        value = actual[r]
        if job["partial"]:
            m_engine, l_engine = stats[r].view(np.float32).astype(np.float64)
            if not np.isfinite(l_engine) or l_engine <= 0:
                fail(f"row {r}: l is {stats[r, 1]:#x}")
                continue
            m64, sigma = result["m64"], result["sigma"]
            if not abs(m_engine - m64) <= sigma + 2.0**-22 * abs(m64):
                fail(f"row {r}: m is {m_engine!r}, float64 {m64!r} +- {sigma + 2.0**-22 * abs(m64)!r}")
            with np.errstate(all="ignore"):
                value = actual[r] / l_engine
        compare_row(job, result, raw[r], value, 1.0, fail, r)

    for message in failures[:10]:
        print(f"MISMATCH {name} {message}")
    return len(failures)


def check_merge(path):
    """Partial jobs over slices of one sequence, merged with their (m, l), against
    the float64 result of one normalized job over the whole slice within its
    bound, and against that job's output within twice the bound; k of the bound
    is the number of blocks each row sees."""
    directory = os.path.dirname(path)
    name = os.path.basename(path)
    parts = {"whole": [], "slice": []}
    with open(path) as f:
        for line in f:
            if line.split():
                kind, number = line.split()
                parts[kind].append(os.path.join(directory, f"job_{number}.txt"))
    if len(parts["whole"]) != 1 or not parts["slice"]:
        print(f"MISMATCH {name}: needs one whole job and at least one slice")
        return 1
    words, inputs, outputs = load(parts["whole"][0])
    whole = fields(words)
    raw, actual, _ = read_outputs(whole, outputs)
    results = evaluate(whole, *read_inputs(whole, inputs), rises_floor=True)
    rows, dim = whole["rows"], whole["dim"]
    top = np.full(rows, -np.inf)
    slices = []
    for slice_path in parts["slice"]:
        slice_words, _, slice_outputs = load(slice_path)
        job = fields(slice_words)
        if not job["partial"] or job["rows"] != rows or job["dim"] != dim:
            print(f"MISMATCH {name}: {os.path.basename(slice_path)} is not a partial job of the same rows")
            return 1
        _, values, stats = read_outputs(job, slice_outputs)
        m, l = stats.view(np.float32).astype(np.float64).T
        slices.append((values, m, l))
        top = np.maximum(top, m)
    failures = []
    with np.errstate(all="ignore"):
        total = np.zeros(rows)
        merged = np.zeros((rows, dim))
        for values, m, l in slices:
            weight = np.where(m > -np.inf, np.exp2(m - top), 0.0)
            total += l * weight
            merged += values * weight[:, None]
        merged /= total[:, None]
        for r, result in enumerate(results):
            if result["kind"] != "finite":
                failures.append(f"row {r} of the whole job is not finite")
                continue
            compare_row(whole, result, raw[r], merged[r], 1.0, failures.append, r)
            apart = np.isfinite(actual[r]) & ~(np.abs(merged[r] - actual[r]) <= 2 * result["bound"])
            for d in np.nonzero(apart)[0][:3]:
                failures.append(f"O({r}, {d}) merged {merged[r, d]!r}, normalized job "
                                f"{actual[r, d]!r} +- {2 * result['bound'][d]!r}")
    for message in failures[:10]:
        print(f"MISMATCH {name} {message}")
    print(f"float64 check: {name} merges {len(slices)} slices, largest difference from the "
          f"normalized job {float(np.abs(merged - actual).max()):.3g}")
    return len(failures)


# independent arithmetic for the model's vectors

def f32(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def bits32(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def round_fp32(sign, magnitude, exponent):
    """FP32 nearest (magnitude * 2^exponent), ties to even, exact."""
    if magnitude == 0:
        return sign << 31
    top = magnitude.bit_length() - 1
    lsb = max(top + exponent - 23, -149)
    shift = lsb - exponent
    if shift <= 0:
        kept = magnitude << -shift
    else:
        kept, rest = magnitude >> shift, magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
    if kept == 1 << 24:
        kept, lsb = 1 << 23, lsb + 1
    if kept >= 1 << 23:
        biased = lsb + 150
        if biased >= 255:
            return sign << 31 | 0x7F800000
        return sign << 31 | biased << 23 | (kept & 0x7FFFFF)
    return sign << 31 | kept


def integer_root(value, degree):
    low, high = 0, 1 << (value.bit_length() // degree + 1)
    while low < high:
        middle = (low + high + 1) // 2
        if middle**degree <= value:
            low = middle
        else:
            high = middle - 1
    return low


def exp2_entry(i):
    """round(2^(20 - i/64)) in integers: n^64 against 2^(1280 - i)."""
    target = 1 << (1280 - i)
    low = integer_root(target, 64)
    return low + 1 if (2 * low + 1)**64 <= 4**32 * target else low


def rcp_entry(j):
    divisor = 257 + 2 * j
    return ((1 << 25) + divisor) // (2 * divisor)


EXP2_TABLE = [exp2_entry(i) for i in range(65)]
RCP_TABLE = [rcp_entry(j) for j in range(128)]


def exp2(y, x):
    if y == x:
        return 1 << 16
    d = np.float32(f32(y)) - np.float32(f32(x))
    if np.isinf(d) or d >= 20:
        return 0
    delta = int(Fraction(float(d)) * 65536 // 1)
    n, f = delta >> 16, delta & 0xFFFF
    i, r = f >> 10, f & 0x3FF
    interpolated = EXP2_TABLE[i] - ((EXP2_TABLE[i] - EXP2_TABLE[i + 1]) * r >> 10)
    return (interpolated + (1 << (n + 3))) >> (n + 4)


def rcp(bits):
    x = (bits & 0x7FFFFF) | 1 << 23
    k = (bits >> 23 & 0xFF) - 127
    y = RCP_TABLE[(x - (1 << 23)) >> 16] << 16
    for _ in range(2):
        t = x * y >> 23
        y = y * ((1 << 33) - t) >> 32
    return round_fp32(0, y, -32 - k)


def vector_expected(parts):
    kind = parts[0]
    if kind in ("add", "mul"):
        a, b = f32(int(parts[1], 16)), f32(int(parts[2], 16))
        result = a + b if kind == "add" else a * b
        return FP32_NAN if np.isnan(result) else bits32(result), int(parts[3], 16)
    if kind == "bf16":
        value = f32(int(parts[1], 16))
        if np.isnan(value):
            return 0x7FC0, int(parts[2], 16)
        return int(np.array([value]).astype(ml_dtypes.bfloat16).view(np.uint16)[0]), int(parts[2], 16)
    if kind == "round":
        return round_fp32(int(parts[1]), int(parts[2], 16), int(parts[3])), int(parts[4], 16)
    if kind == "exp2":
        return exp2(int(parts[1], 16), int(parts[2], 16)), int(parts[3])
    if kind == "rcp":
        return rcp(int(parts[1], 16)), int(parts[2], 16)
    if kind == "exp2_table":
        return EXP2_TABLE[int(parts[1])], int(parts[2])
    if kind == "rcp_table":
        return RCP_TABLE[int(parts[1])], int(parts[2])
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
    if not os.path.isdir(directory):
        print(f"float64 check: no folder {directory}")
        return 1
    failed = 0
    vectors = os.path.join(directory, "att_vectors.txt")
    if os.path.exists(vectors):
        failed += check_vectors(vectors) > 0
    checked = 0
    for path in sorted(glob.glob(os.path.join(directory, "job_*.txt"))):
        try:
            result = check_job(path)
        except (KeyError, ValueError) as error:
            print(f"MISMATCH {os.path.basename(path)}: {error}")
            result = 1
        if result is None:
            continue
        checked += 1
        failed += result > 0
    for path in sorted(glob.glob(os.path.join(directory, "merge_*.txt"))):
        try:
            result = check_merge(path)
        except (KeyError, ValueError) as error:
            print(f"MISMATCH {os.path.basename(path)}: {error}")
            result = 1
        failed += result > 0
    print(f"float64 check: {checked} jobs, {failed} with mismatches, "
          f"largest error {worst[0]:.3g} of the bound")
    print("float64 check: " + ", ".join(f"{value} {key}" for key, value in counts.items()))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
