#!/usr/bin/env python3

import argparse
import random

GENERATORS = {0x3001: 11, 0x7F000001: 3, 0x7FFFFFF900000001: 3}
BLS_P = 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
GENERATORS[BLS_P] = 7


def bitrev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def dft(values, root, p):
    n = len(values)
    return [sum(values[i] * pow(root, i * k, p) for i in range(n)) % p for k in range(n)]


def fft(values, root, p):
    n = len(values)
    if n == 1:
        return list(values)
    even = fft(values[0::2], root * root % p, p)
    odd = fft(values[1::2], root * root % p, p)
    out = [0] * n
    factor = 1
    for k in range(n // 2):
        t = factor * odd[k] % p
        out[k] = (even[k] + t) % p
        out[k + n // 2] = (even[k] - t) % p
        factor = factor * root % p
    return out


def transform(values, root, p):
    result = fft(values, root, p)
    if len(values) <= 64:
        assert result == dft(values, root, p)
    return result


def make_job(kind, log_n, p, width, rng):
    n = 1 << log_n
    r = (1 << width) % p
    root = pow(GENERATORS[p], (p - 1) >> log_n, p)
    coset = rng.randrange(2, p)
    stage = [0] * n
    for s in range(log_n):
        w_s = pow(root, n >> (s + 1), p)
        for j in range(1 << s):
            stage[(1 << s) + j] = pow(w_s, j, p) * r % p
    factor = [rng.randrange(p) for _ in range(n)]
    x = [rng.randrange(p) for _ in range(n)]
    for index, value in enumerate((0, 1, p - 1)):
        if index < n:
            x[index] = value
    header = dict(dif=0, pre=0, post=0, skip=0, table=0, const=0, coset_pre=0, coset_post=0)

    if kind == "dif":
        # natural in, bit-reversed out
        image = x
        spectrum = transform(x, root, p)
        expected = [spectrum[bitrev(k, log_n)] for k in range(n)]
        header.update(dif=1)
    elif kind == "dif_coset":
        # factor entry e holds g^e for the natural-order load
        factor = [pow(coset, e, p) * r % p for e in range(n)]
        image = x
        spectrum = transform([x[i] * pow(coset, i, p) % p for i in range(n)], root, p)
        expected = [spectrum[bitrev(k, log_n)] for k in range(n)]
        header.update(dif=1, pre=1, table=1)
    elif kind == "dit":
        # bit-reversed in, natural out
        image = [x[bitrev(a, log_n)] for a in range(n)]
        expected = transform(x, root, p)
    elif kind == "dit_coset":
        # bit-reversed load, so entry rev(i) holds g^i
        factor = [pow(coset, bitrev(e, log_n), p) * r % p for e in range(n)]
        image = [x[bitrev(a, log_n)] for a in range(n)]
        expected = transform([x[i] * pow(coset, i, p) % p for i in range(n)], root, p)
        header.update(pre=1, table=1)
    elif kind == "dit_inverse":
        # inverse root, then the constant N^-1
        inverse_root = pow(root, p - 2, p)
        for s in range(log_n):
            w_s = pow(inverse_root, n >> (s + 1), p)
            for j in range(1 << s):
                stage[(1 << s) + j] = pow(w_s, j, p) * r % p
        n_inv = pow(n, p - 2, p)
        image = [x[bitrev(a, log_n)] for a in range(n)]
        expected = [v * n_inv % p for v in transform(x, inverse_root, p)]
        header.update(post=1, const=n_inv * r % p)
    elif kind == "dit_inverse_coset":
        inverse_root = pow(root, p - 2, p)
        for s in range(log_n):
            w_s = pow(inverse_root, n >> (s + 1), p)
            for j in range(1 << s):
                stage[(1 << s) + j] = pow(w_s, j, p) * r % p
        n_inv = pow(n, p - 2, p)
        factor = [n_inv * pow(coset, e, p) * r % p for e in range(n)]
        image = [x[bitrev(a, log_n)] for a in range(n)]
        expected = [
            v * n_inv * pow(coset, i, p) % p
            for i, v in enumerate(transform(x, inverse_root, p))
        ]
        header.update(post=1, table=1)
    elif kind == "pointwise":
        r_inv = pow(r, p - 2, p)
        image = x
        expected = [x[e] * factor[e] * r_inv % p for e in range(n)]
        header.update(skip=1, post=1, table=1)
    else:
        raise ValueError(kind)

    header.update(log_m=log_n)
    return image, expected, stage, factor, header


def batch_job(kind, log_n, log_m, p, width, rng):
    """2^(log_n - log_m) transforms of 2^log_m points, the transform index in the high address
    bits. A coset kind fills the buffer and also scales element a by the stage buffer entry
    2^(log_n - 1) + (a mod 2^log_m), before or after the stages."""
    n = 1 << log_n
    m = 1 << log_m
    r = (1 << width) % p
    root = pow(GENERATORS[p], (p - 1) >> log_m, p)
    # random past the 2^log_m-point tables, so a read there shows
    stage = [rng.randrange(p) for _ in range(n)]
    for s in range(log_m):
        w_s = pow(root, m >> (s + 1), p)
        for j in range(1 << s):
            stage[(1 << s) + j] = pow(w_s, j, p) * r % p
    scale = [rng.randrange(1, p) for _ in range(n)]
    factor = [f * r % p for f in scale]
    x = [rng.randrange(p) for _ in range(n)]
    header = dict(log_m=log_m, dif=0, pre=0, post=0, skip=0, table=0, const=0, coset_pre=0,
                  coset_post=0)
    # coset factors past the stage tables, entry n/2 + r for element a with a mod m = r
    coset_scale = [rng.randrange(1, p) for _ in range(m)]
    if "coset" in kind:
        assert log_m < log_n
        for k in range(m):
            stage[(n >> 1) + k] = coset_scale[k] * r % p
    coset = [coset_scale[a % m] for a in range(n)]

    def scaled(values, factors):
        return [v * f % p for v, f in zip(values, factors)]

    def stages(values, dif):
        out = [0] * n
        for base in range(0, n, m):
            if dif:
                spectrum = transform(values[base:base + m], root, p)
                for k in range(m):
                    out[base + k] = spectrum[bitrev(k, log_m)]
            else:
                natural = [values[base + bitrev(i, log_m)] for i in range(m)]
                out[base:base + m] = transform(natural, root, p)
        return out

    image = x
    if kind == "batch_dif":
        expected = stages(x, True)
        header.update(dif=1)
    elif kind == "batch_dit":
        expected = stages(x, False)
    elif kind == "batch_dif_post":
        expected = [v * f % p for v, f in zip(stages(x, True), scale)]
        header.update(dif=1, post=1, table=1)
    elif kind == "batch_dit_pre":
        expected = stages([v * f % p for v, f in zip(x, scale)], False)
        header.update(pre=1, table=1)
    elif kind == "batch_dit_const":
        constant = rng.randrange(1, p)
        expected = [v * constant % p for v in stages(x, False)]
        header.update(post=1, const=constant * r % p)
    elif kind == "scale_twice":
        expected = [v * f * f % p for v, f in zip(x, scale)]
        header.update(pre=1, post=1, skip=1, table=1)
    elif kind == "batch_dif_pre_post":
        expected = scaled(stages(scaled(x, scale), True), scale)
        header.update(dif=1, pre=1, post=1, table=1)
    elif kind == "batch_coset_dif_post":
        expected = scaled(stages(scaled(x, coset), True), scale)
        header.update(dif=1, post=1, table=1, coset_pre=1)
    elif kind == "batch_dit_pre_coset":
        expected = scaled(stages(scaled(x, scale), False), coset)
        header.update(pre=1, table=1, coset_post=1)
    elif kind == "batch_coset_dit":
        expected = stages(scaled(x, coset), False)
        header.update(coset_pre=1)
    elif kind == "batch_dif_coset":
        expected = scaled(stages(x, True), coset)
        header.update(dif=1, coset_post=1)
    elif kind == "batch_dit_const_coset":
        constant = rng.randrange(1, p)
        expected = [v * constant % p for v in scaled(stages(x, False), coset)]
        header.update(post=1, const=constant * r % p, coset_post=1)
    else:
        raise ValueError(kind)
    return image, expected, stage, factor, header


# a header line, then one line per element with the image before and after the job, the stage
# table entry and the factor table entry, in hex
def format_job(job, width, buffer, stage_buf, factor_buf, wait, ready_delay, perf):
    image, expected, stage, factor, header = job
    log_n = len(image).bit_length() - 1
    lines = [
        f"{log_n} {header['log_m']} {header['dif']} {header['pre']} {header['post']} "
        f"{header['skip']} {header['table']} {header['const']:x} {buffer} {stage_buf} "
        f"{factor_buf} {wait} {ready_delay} {perf} {header['coset_pre']} {header['coset_post']}"
    ]
    digits = (width + 3) // 4
    for e in range(len(image)):
        lines.append(
            f"{image[e]:0{digits}x} {expected[e]:0{digits}x} "
            f"{stage[e]:0{digits}x} {factor[e]:0{digits}x}"
        )
    return lines


def late_delay(log_n, log_m):
    """Cycles after which the factor ready comes after the stages even with one lane."""
    return log_m * ((1 << (log_n - 1)) + 48) + 64


RESIDENT_KINDS = ["dif", "dit", "dif_coset", "dit_coset", "dit_inverse", "dit_inverse_coset",
                  "pointwise"]
BATCH_KINDS = ["batch_dif", "batch_dit", "batch_dif_post", "batch_dit_pre", "batch_dit_const",
               "batch_dif_pre_post"]
COSET_KINDS = ["batch_coset_dif_post", "batch_dit_pre_coset", "batch_coset_dit",
               "batch_dif_coset", "batch_dit_const_coset"]


def main():
    parser = argparse.ArgumentParser(
        description="Write the compute jobs of the address generator, scratchpad and lane testbench.")
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--modulus", type=lambda text: int(text, 0), required=True)
    parser.add_argument("--log-n", type=int, nargs="+", required=True)
    parser.add_argument("--kinds", nargs="+", default=RESIDENT_KINDS + BATCH_KINDS + COSET_KINDS)
    parser.add_argument("--perf", action="store_true",
                        help="only the schedule jobs whose cycle counts are checked")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    job = 0

    def add(made, wait, ready_delay, perf=0):
        nonlocal job, lines
        stage_buf = rng.randrange(2)
        lines += format_job(made, args.width, job % 2, stage_buf, 1 - stage_buf, wait,
                            ready_delay, perf)
        job += 1

    if args.perf:
        # four-step column batches of 2^(log_n - 3) points, then every row length
        for log_n in args.log_n:
            log_m = log_n - 3
            add(batch_job("batch_dif_post", log_n, log_m, args.modulus, args.width, rng), 1, 0, 1)
            add(batch_job("batch_dit_pre", log_n, log_m, args.modulus, args.width, rng), 1, 0, 1)
            for kind in ("batch_coset_dif_post", "batch_dit_pre_coset"):
                add(batch_job(kind, log_n, log_m, args.modulus, args.width, rng), 1, 0, 1)
            for log_m in range(1, log_n):
                for kind in ("batch_dif", "batch_dit"):
                    add(batch_job(kind, log_n, log_m, args.modulus, args.width, rng), 0, 0, 1)
            add(make_job("dif", log_n, args.modulus, args.width, rng), 0, 0, 1)
            add(make_job("dit", log_n, args.modulus, args.width, rng), 0, 0, 1)
    else:
        for log_n in args.log_n:
            for kind in args.kinds:
                if kind.startswith("batch_"):
                    continue
                add(make_job(kind, log_n, args.modulus, args.width, rng), 0, 0)
            # the same coset and pointwise jobs waiting for their factor table
            for kind in ("dif_coset", "dit_inverse_coset", "pointwise"):
                if kind in args.kinds:
                    add(make_job(kind, log_n, args.modulus, args.width, rng), 1,
                        late_delay(log_n, log_n))
            # two factor passes back to back, each waiting for its own ready
            if "pointwise" in args.kinds:
                add(batch_job("scale_twice", log_n, 0, args.modulus, args.width, rng), 1,
                    late_delay(log_n, 0))
        for log_n in args.log_n:
            for log_m in range(1, log_n):
                for kind in args.kinds:
                    if not kind.startswith("batch_") or kind in COSET_KINDS:
                        continue
                    made = batch_job(kind, log_n, log_m, args.modulus, args.width, rng)
                    table = made[4]["table"]
                    if kind == "batch_dif_post" and log_m % 2 == 0:
                        add(made, 0, 0)
                    elif table or kind == "batch_dit_const":
                        add(made, 1, late_delay(log_n, log_m))
                    else:
                        add(made, 0, 0)
        # coset jobs fill the buffer, so they run at the largest size only
        # the stage passes of the forward kind finish before its late factor ready, after the
        # coset pass
        log_n = max(args.log_n)
        for log_m in range(log_n):
            for kind in args.kinds:
                if kind not in COSET_KINDS:
                    continue
                made = batch_job(kind, log_n, log_m, args.modulus, args.width, rng)
                if made[4]["table"]:
                    add(made, 1, late_delay(log_n, log_m) + (1 << log_n) + 64)
                else:
                    add(made, 0, 0)
    with open(args.out, "w") as out:
        out.write(f"{job}\n")
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
