"""Reference model of the peak search, written from the Peak search section."""

CANDIDATES = 8
LIST_DEPTH = 8
MASK64 = (1 << 64) - 1
E1C = 3


def circular_distance(tau_a, tau_b, points):
    diff = abs(tau_a - tau_b)
    return min(diff, points - diff)


def within(tau_a, tau_b, window, points):
    return circular_distance(tau_a, tau_b, points) < window


class Entry:
    def __init__(self, power, exponent, tau, bin_index):
        self.power = power
        self.exponent = exponent  # block exponent
        self.tau = tau
        self.bin = bin_index

    def value(self):
        return self.power << (2 * self.exponent)


def list_update(entries, point, window, points):
    hits = [e for e in entries if within(e.tau, point.tau, window, points)]
    if hits:
        if all(point.value() > e.value() for e in hits):
            entries = [e for e in entries if e not in hits]
        else:
            return entries
    elif len(entries) == LIST_DEPTH and point.value() <= entries[-1].value():
        return entries
    position = 0
    while position < len(entries) and entries[position].value() >= point.value():
        position += 1
    entries = entries[:position] + [point] + entries[position:]
    return entries[:LIST_DEPTH]


def ratio_at_least(lhs, lhs_exp4, rhs, rhs_exp4):
    """lhs * 4^lhs_exp4 >= rhs * 4^rhs_exp4 with integer exponents."""
    low = min(lhs_exp4, rhs_exp4)
    return (lhs << (2 * (lhs_exp4 - low))) >= (rhs << (2 * (rhs_exp4 - low)))


def run_job(job, beats, points):
    """beats: list of (bin, exponent, [(i, q, tau)] * 4, bin_start, bin_end).

    An E1C job sees only the lags below N/2, and its window and point count are those of N/2 lags."""
    window = job["window"]
    period = points // 2 if job["signal"] == E1C else points
    lists = [[] for _ in range(4)]
    floor_sum = 0
    ref_exp = None
    bin_sum = 0
    for bin_index, exponent, quad, bin_start, bin_end in beats:
        if ref_exp is None:
            ref_exp = exponent
        if bin_start:
            bin_sum = 0
        for lane, (i_val, q_val, tau) in enumerate(quad):
            if tau >= period:
                continue
            power = i_val * i_val + q_val * q_val
            bin_sum += power
            lists[lane] = list_update(
                lists[lane], Entry(power, exponent, tau, bin_index), window, period
            )
        if bin_end:
            shift = 2 * (exponent - ref_exp)
            aligned = bin_sum << shift if shift >= 0 else bin_sum >> (-shift)
            floor_sum = min(floor_sum + aligned, MASK64)
    if ref_exp is None:
        ref_exp = 0

    ordered = []
    for lane, entries in enumerate(lists):
        for position, entry in enumerate(entries):
            ordered.append((-entry.value(), lane, position, entry))
    ordered.sort(key=lambda item: item[:3])
    kept = []
    for _, _, _, entry in ordered:
        if len(kept) == CANDIDATES:
            break
        if all(not within(entry.tau, k.tau, window, period) for k in kept):
            kept.append(entry)

    peak = kept[0] if kept else Entry(0, 0, 0, 0)
    second = kept[1] if len(kept) > 1 else Entry(0, 0, 0, 0)
    bins = job["bin_count"]
    pass_floor = ratio_at_least(
        peak.power * period * bins * 256, peak.exponent - ref_exp,
        job["thr_floor"] * floor_sum, 0,
    )
    pass_second = ratio_at_least(
        peak.power * 256, peak.exponent,
        job["thr_second"] * second.power, second.exponent,
    )
    cands = []
    for entry in kept:
        code_point = (points - entry.tau) % points
        word = (code_point << 32) | ((entry.bin & 0xFF) << 24) | ((2 * entry.exponent) << 16)
        cands.append(word | entry.power)
    cands += [0] * (CANDIDATES - len(cands))
    if job["aborted"]:
        return {"id": job["id"], "channel": job["channel"], "start": 0, "capture_bad": 0, "aborted": 1,
                "pass_floor": 0, "pass_second": 0, "count": 0, "floor_sum": 0, "floor_exponent": 0,
                "saturated": 0, "cands": [0] * CANDIDATES}
    return {
        "id": job["id"],
        "channel": job["channel"],
        "start": job["start"],
        "capture_bad": job["capture_bad"],
        "aborted": job["aborted"],
        "pass_floor": int(pass_floor),
        "pass_second": int(pass_second),
        "count": len(kept),
        "floor_sum": floor_sum,
        "floor_exponent": 2 * ref_exp,
        "saturated": job["saturated"],
        "cands": cands,
    }
