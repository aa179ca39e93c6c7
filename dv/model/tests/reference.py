"""Scalar reference of one call"""

import math


def reference_call(profile, channel, apriori, known, parity, arithmetic="fixed", gain=4.0):
    """Loop-by-loop threshold call: returns (extrinsic, x_hat, e_hat, syndrome, vote) lists."""
    k, j, t_len = profile.k, profile.j, profile.t_len
    taps = [list(profile.taps[i][:j]) for i in range(k)]
    steps = -(-t_len // k)
    n_par = steps + profile.m
    fixed = arithmetic == "fixed"
    offset = profile.offset if fixed else profile.offset / gain

    def hard(position):
        return 1 if channel[position] < 0 else 0

    def reliability(position):
        a = -apriori[position] if hard(position) else apriori[position]
        return abs(channel[position]) + a

    def member(stream, step):
        """None for a known zero, else the column position."""
        if step < 0 or step >= steps:
            return None
        position = step * k + stream
        if position >= t_len or known[position]:
            return None
        return position

    messages = {}
    syndrome = []
    check_members = []
    for n in range(n_par):
        members = [(stream, n - b) for stream in range(k) for b in taps[stream]]
        live = [(s, l, member(s, l)) for s, l in members if member(s, l) is not None]
        check_members.append(live)
        s_n = (1 if parity[n] < 0 else 0)
        for _, _, position in live:
            s_n ^= hard(position)
        syndrome.append(s_n)

        # entries: (magnitude, sign, key) with the parity bit last
        entries = [(abs(reliability(pos)), 1 if reliability(pos) < 0 else 0, (s, l)) for s, l, pos in live]
        entries.append((abs(parity[n]), 0, "parity"))
        product = s_n
        for _, sign, _ in entries:
            product ^= sign
        for index, (_, sign, key) in enumerate(entries):
            if key == "parity":
                continue
            others = [e[0] for x, e in enumerate(entries) if x != index]
            smallest = min(others) if others else (127 if fixed else math.inf)
            magnitude = max(smallest - offset, 0)
            messages[(n, key)] = -magnitude if product ^ sign else magnitude

    # decision feedback: flips of members in strictly earlier groups of eight steps
    flips = {}

    def feedback_parity(n, step):
        parity_bit = 0
        for s, l, _ in check_members[n]:
            if l // 8 < step // 8:
                parity_bit ^= flips[(s, l)]
        return parity_bit

    def corrected(n, stream, step):
        message = messages[(n, (stream, step))]
        if profile.feedback and feedback_parity(n, step):
            return -message
        return message

    extrinsic, x_hat, e_hat, vote = [], [], [], []
    for position in range(t_len):
        if profile.feedback and position % (8 * k) == 0:
            # decide the whole group first, so flips reach later groups only
            for later in range(position, min(position + 8 * k, t_len)):
                if known[later]:
                    continue
                s, l = later % k, later // k
                v_later = reliability(later) + sum(corrected(l + b, s, l) for b in taps[s])
                flips[(s, l)] = (1 if v_later < 0 else 0) ^ (1 if reliability(later) < 0 else 0)
        if known[position]:
            extrinsic.append(0)
            x_hat.append(0)
            e_hat.append(0)
            vote.append(None)
            continue
        stream, step = position % k, position // k
        total = sum(corrected(step + b, stream, step) for b in taps[stream])
        v = reliability(position) + total
        e = 1 if v < 0 else 0
        if fixed:
            e_err = max(-63, min(63, (total * profile.scale + 8) >> 4))
        else:
            e_err = total * profile.scale / 16
        extrinsic.append(-e_err if hard(position) else e_err)
        x_hat.append(hard(position) ^ e)
        e_hat.append(e)
        vote.append(v)
    return extrinsic, x_hat, e_hat, syndrome, vote
