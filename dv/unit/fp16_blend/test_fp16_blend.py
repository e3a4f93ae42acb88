# =============================================================================
# test_fp16_blend.py : model RGBA16F blend and resolve against softfloat
# =============================================================================
import pathlib
import random
import subprocess

import pytest
import softfloatpy as sf

ROOT = pathlib.Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "unit" / "fp16_blend"
CLI = BUILD / "qm_blend_cli"

NAN16 = 0x7E00
FACTORS = range(16)      # 15 is reserved and acts as ZERO
OPERATIONS = range(8)    # 5 to 7 are reserved and act as add
SEED = 20261220


# -----------------------------------------------------------------------------
# softfloat side
# -----------------------------------------------------------------------------
def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def f16_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def to32(bits):
    return sf.f16_to_f32(f16(bits))


ONE = sf.f16_to_f32(f16(0x3C00))
ZERO = sf.f16_to_f32(f16(0x0000))


def inverse(x):
    return sf.f32_sub(ONE, x)


def factor(code, channel, s, d, c):
    if code == 1:
        return ONE
    if code in (2, 3):
        x = s[channel]
    elif code in (4, 5):
        x = d[channel]
    elif code in (6, 7):
        x = s[3]
    elif code in (8, 9):
        x = d[3]
    elif code in (10, 11):
        x = c[channel]
    elif code in (12, 13):
        x = c[3]
    elif code == 14:
        if channel == 3:
            return ONE
        inv = inverse(d[3])
        return s[3] if sf.f32_lt_quiet(s[3], inv) else inv
    else:
        return ZERO
    return inverse(x) if code % 2 else x


def store(value):
    h = sf.f32_to_f16(value)
    return NAN16 if sf.f16_is_nan(h) else f16_bits(h)


def blend_channel(op, fs, fd, channel, src, dst, cst):
    if op in (3, 4):
        s, d = to32(src[channel]), to32(dst[channel])
        take = sf.f32_lt_quiet(s, d) if op == 3 else sf.f32_lt_quiet(d, s)
        pick = src[channel] if take else dst[channel]
        return NAN16 if sf.f16_is_nan(f16(pick)) else pick
    s = [to32(v) for v in src]
    d = [to32(v) for v in dst]
    c = [to32(v) for v in cst]
    ps = sf.f32_mul(s[channel], factor(fs, channel, s, d, c))
    pd = sf.f32_mul(d[channel], factor(fd, channel, s, d, c))
    if op == 1:
        return store(sf.f32_sub(ps, pd))
    if op == 2:
        return store(sf.f32_sub(pd, ps))
    return store(sf.f32_add(ps, pd))


def reference_blend(opc, srcc, dstc, opa, srca, dsta, src, dst, cst):
    sv = [(src >> (16 * k)) & 0xFFFF for k in range(4)]
    dv = [(dst >> (16 * k)) & 0xFFFF for k in range(4)]
    cv = [(cst >> (16 * k)) & 0xFFFF for k in range(4)]
    out = 0
    for channel in range(4):
        if channel == 3:
            value = blend_channel(opa, srca, dsta, channel, sv, dv, cv)
        else:
            value = blend_channel(opc, srcc, dstc, channel, sv, dv, cv)
        out |= value << (16 * channel)
    return out


# Resolve: exact sum in fp64, quarter, one rounding to fp16
def reference_resolve(samples):
    out = 0
    for channel in range(4):
        values = [(s >> (16 * channel)) & 0xFFFF for s in samples]
        halves = [f16(v) for v in values]
        if any(sf.f16_is_nan(h) for h in halves):
            result = NAN16
        elif any(sf.f16_is_inf(h) for h in halves):
            signs = {v >> 15 for v, h in zip(values, halves) if sf.f16_is_inf(h)}
            result = NAN16 if len(signs) == 2 else (0xFC00 if 1 in signs else 0x7C00)
        else:
            total = sf.f16_to_f64(halves[0])
            for h in halves[1:]:
                total = sf.f64_add(total, sf.f16_to_f64(h))
            quarter = sf.f64_mul(total, sf.f16_to_f64(f16(0x3400)))
            result = f16_bits(sf.f64_to_f16(quarter))
        out |= result << (16 * channel)
    return out


# -----------------------------------------------------------------------------
# Operands
# -----------------------------------------------------------------------------
def operand(rng):
    kind = rng.randrange(10)
    sign = rng.randrange(2) << 15
    if kind == 0:
        return sign | rng.randrange(1, 0x400)                      # subnormal
    if kind == 1:
        return sign | 0x7C00                                       # infinity
    if kind == 2:
        return 0x7C00 | sign | rng.randrange(1, 0x400)             # NaN
    if kind == 3:
        return sign                                                # zero
    if kind == 4:
        return rng.choice([0x3C00, 0x3BFF, 0x3C01, 0x0001, 0x7BFF, 0x0400])
    if kind in (5, 6):
        return rng.randrange(0, 0x3C01)                            # [0, 1]
    return rng.randrange(0x10000) & ~(0x7C00 if rng.random() < 0.1 else 0)


def color(rng):
    value = 0
    for k in range(4):
        value |= operand(rng) << (16 * k)
    return value


def cases():
    rng = random.Random(SEED)
    lines = []
    for fs in FACTORS:
        for fd in FACTORS:
            for op in OPERATIONS:
                for _ in range(3):
                    lines.append((op, fs, fd, rng.randrange(8), rng.randrange(16), rng.randrange(16),
                                  color(rng), color(rng), color(rng)))
    for _ in range(4000):
        lines.append((rng.randrange(8), rng.randrange(16), rng.randrange(16), rng.randrange(8),
                      rng.randrange(16), rng.randrange(16), color(rng), color(rng), color(rng)))
    return lines


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@pytest.fixture(scope="module")
def cli():
    BUILD.mkdir(parents=True, exist_ok=True)
    sources = [ROOT / "dv/model/qm_blend_cli.cpp", ROOT / "dv/model/qm_pixel.cpp"]
    subprocess.run(["c++", "-std=c++17", "-O2", "-ffp-contract=off", "-I" + str(ROOT / "dv/model"),
                    "-I" + str(ROOT / "dv/tb"), *map(str, sources), "-o", str(CLI)], check=True)
    return CLI


def run_cli(cli, lines):
    result = subprocess.run([str(cli)], input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [int(word, 16) for word in result.stdout.split()]


def test_blend_every_factor_and_operation(cli):
    operands = cases()
    text = ["blend %x %x %x %x %x %x %016x %016x %016x" % case for case in operands]
    results = run_cli(cli, text)
    assert len(results) == len(operands)
    failures = []
    for line, case, got in zip(text, operands, results):
        want = reference_blend(*case)
        if got != want:
            failures.append("%s: model %016x softfloat %016x" % (line, got, want))
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)


def test_resolve(cli):
    rng = random.Random(SEED + 1)
    samples = [[color(rng) for _ in range(4)] for _ in range(3000)]
    text = ["resolve %016x %016x %016x %016x" % tuple(s) for s in samples]
    results = run_cli(cli, text)
    failures = [("%s: model %016x softfloat %016x" % (line, got, reference_resolve(s)))
                for line, s, got in zip(text, samples, results) if got != reference_resolve(s)]
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)
