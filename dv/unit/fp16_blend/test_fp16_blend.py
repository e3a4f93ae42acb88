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
    kind = rng.randrange(12)
    sign = rng.randrange(2) << 15
    if kind == 10:
        exponent = rng.randrange(31)                               # binade edge
        return sign | (exponent << 10) | rng.choice([0x000, 0x001, 0x3FE, 0x3FF])
    if kind == 11:
        return rng.choice([0x3400, 0x3800, 0x3A00])                # ulp fractions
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


# Largest code of each binade, its ulp, and the code one above
def binade_edges():
    for exponent in range(31):
        top = (exponent << 10) | 0x3FF
        ulp_exp = max(exponent, 1) - 25
        ulp = 1 << (ulp_exp + 24) if ulp_exp < -14 else (ulp_exp + 15) << 10
        yield exponent, top, ulp


QUARTERS = [0x0000, 0x3400, 0x3800, 0x3A00, 0x3C00]


def test_binade_boundaries(cli):
    # top * ONE +- ulp * CONST_ALPHA lands on top plus k/4 ulp. Half an ulp ties
    # up because top is odd, and 65504 plus half an ulp is infinity.
    lines = []
    for exponent, top, ulp in binade_edges():
        for sign in (0, 0x8000):
            for quarters, alpha in enumerate(QUARTERS):
                cst = alpha << 48
                lines.append(("blend 0 1 c 0 1 c %016x %016x %016x" % (sign | top, sign | ulp, cst),
                              sign | (top + 1 if quarters >= 2 else top)))
                if exponent < 30:
                    lines.append(("blend 1 1 c 0 1 c %016x %016x %016x"
                                  % (sign | (top + 1), sign | ulp, cst),
                                  sign | (top + 1 if quarters <= 2 else top)))
    results = run_cli(cli, [line for line, _ in lines])
    failures = []
    for (line, want), got in zip(lines, results):
        fields = [int(word, 16) for word in line.split()[1:]]
        soft = reference_blend(*fields) & 0xFFFF
        if (got & 0xFFFF) != want or soft != want:
            failures.append("%s: model %04x softfloat %04x expected %04x"
                            % (line, got & 0xFFFF, soft, want))
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)


def test_binade_boundaries_resolve(cli):
    lines, wants = [], []
    for exponent, top, _ in binade_edges():
        for sign in (0, 0x8000):
            for high in range(5):
                samples = [sign | (top + 1 if k < high else top) for k in range(4)]
                want = sign | (top + 1 if high >= 2 else top)
                if exponent == 30 and high:
                    want = sign | 0x7C00
                lines.append("resolve %016x %016x %016x %016x" % tuple(samples))
                wants.append((samples, want))
    results = run_cli(cli, lines)
    failures = [("%s: model %04x softfloat %04x expected %04x"
                 % (line, got, reference_resolve(samples), want))
                for line, (samples, want), got in zip(lines, wants, results)
                if got != want or reference_resolve(samples) != want]
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)


def test_random_operands_reach_binade_edges():
    rng = random.Random(SEED)
    edges = {top for _, top, _ in binade_edges()} | {top + 1 for _, top, _ in binade_edges()}
    seen = {operand(rng) & 0x7FFF for _ in range(20000)}
    assert edges <= seen


# Random factors and operations on operands paired across a binade edge. The
# count of pairs whose plain sum carries into the next binade shows that the
# draw reaches the edges.
def edge_case(rng):
    src = dst = 0
    for k in range(4):
        exponent, top, ulp = list(binade_edges())[rng.randrange(31)]
        sign = rng.randrange(2) << 15
        src |= (sign | top + rng.randrange(2)) << (16 * k)
        dst |= (sign | rng.choice([ulp, ulp + 1, ulp * 2 if ulp < 0x400 else ulp + 0x400])) << (16 * k)
    return (rng.randrange(8), rng.randrange(16), rng.randrange(16), rng.randrange(8),
            rng.randrange(16), rng.randrange(16), src, dst, color(rng))


def carried(value):
    h = sf.f32_to_f16(value)
    bits = f16_bits(h)
    exact = sf.f32_eq(sf.f16_to_f32(h), value)
    return not exact and (bits & 0x3FF) == 0 and (bits & 0x7C00) != 0


def test_blend_near_binade_edges(cli):
    rng = random.Random(SEED + 2)
    operands = [edge_case(rng) for _ in range(4000)]
    text = ["blend %x %x %x %x %x %x %016x %016x %016x" % case for case in operands]
    results = run_cli(cli, text)
    failures = []
    carries = 0
    for line, case, got in zip(text, operands, results):
        want = reference_blend(*case)
        if got != want:
            failures.append("%s: model %016x softfloat %016x" % (line, got, want))
        src = [to32((case[6] >> (16 * k)) & 0xFFFF) for k in range(4)]
        dst = [to32((case[7] >> (16 * k)) & 0xFFFF) for k in range(4)]
        carries += sum(carried(sf.f32_add(src[k], dst[k])) for k in range(4))
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)
    assert carries > 100


def test_resolve(cli):
    rng = random.Random(SEED + 1)
    samples = [[color(rng) for _ in range(4)] for _ in range(3000)]
    text = ["resolve %016x %016x %016x %016x" % tuple(s) for s in samples]
    results = run_cli(cli, text)
    failures = [("%s: model %016x softfloat %016x" % (line, got, reference_resolve(s)))
                for line, s, got in zip(text, samples, results) if got != reference_resolve(s)]
    assert not failures, "\n".join(failures[:20]) + "\n%d mismatches" % len(failures)
