#!/usr/bin/env python3
"""Independent recomputation of the vectors printed by model_selftest --dump."""

import sys

M64 = (1 << 64) - 1
MAP_BITS = 144


def step(x):
    x ^= (x << 13) & M64
    x ^= x >> 7
    x ^= (x << 17) & M64
    return x


def rows(seed, count):
    x = ((~seed & 0xFFFFFFFF) << 32) | seed
    out = []
    for _ in range(count):
        x = step(x)
        out.append(x)
    return out


def fill(seed):
    r = rows(seed, 192)
    return [r[3 * g] | (r[3 * g + 1] << 64) | ((r[3 * g + 2] & 0xFFFF) << 128) for g in range(64)]


def weight_columns():
    three = [v for v in range(512) if bin(v).count("1") == 3]
    five = [v for v in range(512) if bin(v).count("1") == 5]
    return three + five[:68]


COLUMNS = weight_columns()


def check_bits(data):
    c = 0
    for i in range(152):
        if (data >> i) & 1:
            c ^= COLUMNS[i]
    return c


def features(pixels, sats, kernels, thresholds, weights, t2):
    p = [pixels[r * 16:(r + 1) * 16] for r in range(16)]
    x = [[p[2 * i][2 * j] + p[2 * i][2 * j + 1] + p[2 * i + 1][2 * j] + p[2 * i + 1][2 * j + 1]
          for j in range(8)] for i in range(8)]
    m = 0
    for f in range(16):
        w = [1 if (kernels[f] >> k) & 1 else -1 for k in range(9)]
        sw = sum(w)
        c = [[0] * 6 for _ in range(6)]
        for r in range(6):
            for col in range(6):
                window = [x[r + k // 3][col + k % 3] for k in range(9)]
                a = 9 * sum(wk * xk for wk, xk in zip(w, window)) - sw * sum(window)
                c[r][col] = 1 if a >= thresholds[f] else 0
        for i in range(3):
            for j in range(3):
                q = c[2 * i][2 * j] | c[2 * i][2 * j + 1] | c[2 * i + 1][2 * j] | c[2 * i + 1][2 * j + 1]
                m |= q << (48 * i + 16 * j + f)
    sig = 0
    for g in range(64):
        agree = MAP_BITS - bin((weights[g] ^ m) & ((1 << MAP_BITS) - 1)).count("1")
        if agree >= t2[g]:
            sig |= 1 << g
    total = sum(pixels)
    return sig, (total >> 16) & 15, sum(sats)


def band_hash(sig, bright, hash_seed, bands, part_size):
    r = rows(hash_seed, 68)
    out = []
    for b in range(bands):
        key = 0
        m = 0
        while b + m * bands < 8:
            key |= ((sig >> (8 * (b + m * bands))) & 0xFF) << (8 * m)
            m += 1
        key |= bright << 64
        h = 0
        for i in range(68):
            if (key >> i) & 1:
                h ^= r[i]
        idx = (h & 0x7FF) & ((64 << part_size) - 1)
        pos = [(h >> (16 + 6 * m)) & 63 for m in range(4)]
        out.append((idx, pos))
    return out


def check_tile(f):
    wseed, hseed, bands, psize = (int(v, 0) for v in f[1:5])
    kernels = [int(v) for v in f[5:21]]
    thresholds = [int(v) for v in f[21:37]]
    t2 = [int(v) for v in f[37:101]]
    pixels = [int(v) for v in f[101:357]]
    sats = [int(v) for v in f[357:613]]
    sig, bright, satcnt = (int(v, 0) for v in f[613:616])
    rest = [int(v) for v in f[616:]]
    expect = features(pixels, sats, kernels, thresholds, fill(wseed), t2)
    if expect != (sig, bright, satcnt):
        return f"features {sig:#x} {bright} {satcnt}, expected {expect[0]:#x} {expect[1]} {expect[2]}"
    for b, (idx, pos) in enumerate(band_hash(sig, bright, hseed, bands, psize)):
        if rest[5 * b:5 * b + 5] != [idx] + pos:
            return f"band {b} {rest[5 * b:5 * b + 5]}, expected {[idx] + pos}"
    return None


def check_row(f):
    seed, g = int(f[1]), int(f[2])
    w0, w1, w2 = (int(v, 0) for v in f[3:6])
    t2, check = int(f[6]), int(f[7])
    data = w0 | (w1 << 64) | (w2 << 128) | (t2 << 144)
    expect = fill(seed)[g] | (72 << 144)
    if data != expect:
        return f"fill row {g} of seed {seed} is {data:#x}, expected {expect:#x}"
    if check != check_bits(data):
        return f"check bits {check:#x} of fill row {g}, expected {check_bits(data):#x}"
    return None


def main():
    checked = {"tile": 0, "wrow": 0}
    for line in sys.stdin:
        f = line.split()
        if not f or f[0] not in checked:
            continue
        problem = check_tile(f) if f[0] == "tile" else check_row(f)
        if problem:
            print(f"FAIL crosscheck: {problem}")
            return 1
        checked[f[0]] += 1
    if checked["tile"] == 0 or checked["wrow"] == 0:
        print("FAIL crosscheck: no vectors")
        return 1
    print(f"PASS crosscheck ({checked['tile']} tiles, {checked['wrow']} weight rows)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
