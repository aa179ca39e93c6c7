"""Self-orthogonal tap sets"""

import functools
import itertools
import math

import numpy as np

from . import constants as pkg

DEFAULT_TAPS = ((0, 3, 4, 12), (0, 2, 7, 13))


def tap_differences(taps):
    return [a - b for a, b in itertools.permutations(taps, 2) if a > b]


def orthogonality_violations(taps):
    """Return the repeated positive differences, per generator and across generators.

    A difference that occurs twice, in one generator or in two, lets another error
    bit enter two checks of the decoded bit.
    """
    owner = {}
    violations = []
    for generator, delays in enumerate(taps):
        for difference in tap_differences(delays):
            if difference in owner:
                violations.append((difference, owner[difference], generator))
            else:
                owner[difference] = generator
    return violations


def is_self_orthogonal(taps):
    return not orthogonality_violations(taps)


def check_taps(k, m, j, taps):
    """Return the commit error names for the code fields, in code order."""
    errors = []
    if not 1 <= k <= pkg.K_MAX:
        errors.append("COMMIT_ERR_K")
    if not 1 <= m <= pkg.M_MAX:
        errors.append("COMMIT_ERR_M")
    if j not in (4, 6):
        errors.append("COMMIT_ERR_J")
    if errors:
        return errors
    if len(taps) < k or any(len(delays) < j for delays in taps[:k]):
        return ["COMMIT_ERR_J"]
    used = [tuple(delays[:j]) for delays in taps[:k]]
    if any(tap > m or tap < 0 for delays in used for tap in delays):
        errors.append("COMMIT_ERR_TAP_RANGE")
    if any(len(set(delays)) != len(delays) for delays in used):
        errors.append("COMMIT_ERR_TAP_REPEAT")
    return errors


def check_tap_set(k, m, j, taps):
    """Commit errors plus NOT_SELF_ORTHOGONAL when the set fails the CSOC rule."""
    errors = check_taps(k, m, j, taps)
    if not errors and not is_self_orthogonal([delays[:j] for delays in taps[:k]]):
        errors.append("NOT_SELF_ORTHOGONAL")
    return errors


def build_taps(k, j, m_max=pkg.M_MAX, seed=0):
    """Build a self-orthogonal tap set, deterministic for a seed.

    A seeded greedy draw is tried first, and a seeded annealing search takes over
    when the greedy draws run past m_max. Returns (taps, m) with m the largest
    delay, or raises ValueError when no self-orthogonal set was found.
    """
    taps, m, violations = closest_taps(k, j, m_max, seed)
    if violations:
        raise ValueError(f"no self-orthogonal set found for k={k}, J={j}, m<={m_max}")
    return taps, m


@functools.lru_cache(maxsize=64)
def closest_taps(k, j, m_max=pkg.M_MAX, seed=0, iterations=400000):
    """Return (taps, m, violations) with the fewest repeated differences found.

    Note that k=4, J=6 has no self-orthogonal set below m=64 (the smallest scope
    of four 6-mark rulers with disjoint differences), so within the profile limit
    of m=63 this returns a set with a few repeated differences.
    """
    rng = np.random.default_rng(seed)
    for _ in range(200):
        taps = _draw_set(k, j, m_max, rng)
        if taps is not None:
            return _finish(taps, [])
    taps = _anneal(k, j, m_max, rng, iterations)
    return _finish(taps, orthogonality_violations(taps))


def _finish(taps, violations):
    taps = tuple(tuple(sorted(delays)) for delays in taps)
    return taps, max(max(delays) for delays in taps), violations


def _draw_set(k, j, m_max, rng):
    used = set()
    taps = []
    for _ in range(k):
        delays = _draw_generator(j, m_max, used, rng)
        if delays is None:
            return None
        used.update(tap_differences(delays))
        taps.append(delays)
    return taps


def _draw_generator(j, m_max, used, rng):
    for _ in range(16):
        delays = [0]
        differences = set()
        while len(delays) < j:
            candidates = []
            for tap in range(delays[-1] + 1, m_max + 1):
                new = {tap - mark for mark in delays}
                if not (new & used) and not (new & differences):
                    candidates.append(tap)
                    if len(candidates) == 4:
                        break
            if not candidates:
                break
            pick = 0
            while pick + 1 < len(candidates) and rng.random() < 0.5:
                pick += 1
            tap = candidates[pick]
            differences.update(tap - mark for mark in delays)
            delays.append(tap)
        if len(delays) == j:
            return delays
    return None


def _anneal(k, j, m_max, rng, iterations):
    marks = [[0] + sorted(rng.choice(np.arange(1, m_max + 1), j - 1, replace=False).tolist())
             for _ in range(k)]
    count = [0] * (m_max + 1)
    for delays in marks:
        for difference in tap_differences(delays):
            count[difference] += 1
    cost = sum(c - 1 for c in count if c > 1)
    best_cost, best = cost, [list(delays) for delays in marks]
    draws = rng.random((iterations, 4))

    # move one nonzero mark, accept by the Metropolis rule with a falling temperature
    for iteration in range(iterations):
        if best_cost == 0:
            break
        generator = int(draws[iteration, 0] * k)
        index = 1 + int(draws[iteration, 1] * (j - 1))
        new = 1 + int(draws[iteration, 2] * m_max)
        delays = marks[generator]
        if new in delays:
            continue
        others = [mark for position, mark in enumerate(delays) if position != index]
        removed = [abs(delays[index] - mark) for mark in others]
        added = [abs(new - mark) for mark in others]
        delta = 0
        for difference in removed:
            count[difference] -= 1
            delta -= count[difference] >= 1
        for difference in added:
            delta += count[difference] >= 1
            count[difference] += 1
        temperature = max(0.05, 1.0 - iteration / iterations)
        if delta <= 0 or draws[iteration, 3] < math.exp(-delta / temperature):
            delays[index] = new
            cost += delta
            if cost < best_cost:
                best_cost, best = cost, [list(d) for d in marks]
        else:
            for difference in added:
                count[difference] -= 1
            for difference in removed:
                count[difference] += 1
    return best
