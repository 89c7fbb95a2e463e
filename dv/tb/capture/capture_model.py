"""Reference model of the capture, written from the Capture section."""

import math


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


COS_TABLE = [round_away(15 * math.cos(2 * math.pi * (k + 0.5) / 32)) for k in range(32)]
SIN_TABLE = [round_away(15 * math.sin(2 * math.pi * (k + 0.5) / 32)) for k in range(32)]


def point_word(total, shift):
    if shift:
        total = (total + (1 << (shift - 1))) >> shift
    return max(-128, min(127, total)) & 0xFF


def capture(samples, points, dwell, step, carrier, shift):
    """samples: list of (i, q) for n = 0 .. dwell-1. Returns the N point words."""
    phase = 0
    mixed = []
    for i_val, q_val in samples[:dwell]:
        k = phase >> 27
        c, s = COS_TABLE[k], SIN_TABLE[k]
        mixed.append((i_val * c + q_val * s, q_val * c - i_val * s))
        phase = (phase + carrier) % (1 << 32)
    sums = [None] * points
    if points <= dwell:
        for n, (mi, mq) in enumerate(mixed):
            p = (n * step) >> 32
            if sums[p] is None:
                sums[p] = [0, 0]
            sums[p][0] += mi
            sums[p][1] += mq
    else:
        for n, (mi, mq) in enumerate(mixed):
            low = n * step
            high = (n + 1) * step
            first = -(-low // (1 << 32))
            for p in range(first, points):
                if p * (1 << 32) >= high and n != dwell - 1:
                    break
                sums[p] = [mi, mq]
    words = []
    for entry in sums:
        if entry is None:
            words.append(None)
        else:
            words.append((point_word(entry[0], shift) << 8) | point_word(entry[1], shift))
    return words
