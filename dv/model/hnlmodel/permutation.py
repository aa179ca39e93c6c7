"""Bank-safe permutations"""

import numpy as np

from . import constants as pkg


def make_permutation(t_len, seed=0):
    """Draw a permutation of 0..t_len-1 that meets the bank rule.

    Every aligned group of 16 positions takes each bank exactly once: bank b gives
    group g its row rows[b][g], and lanes[g] assigns the 16 banks to the lanes.
    """
    if t_len % pkg.LANES or not 0 < t_len <= pkg.T_MAX:
        raise ValueError(f"T={t_len} is not a multiple of 16 in 16..1024")
    groups = t_len // pkg.LANES
    rng = np.random.default_rng(seed)
    rows = np.stack([rng.permutation(groups) for _ in range(pkg.BANKS)])
    lanes = np.stack([rng.permutation(pkg.BANKS) for _ in range(groups)])
    group = np.arange(groups)[:, None]
    perm = pkg.BANKS * rows[lanes, group] + lanes
    return perm.reshape(-1).astype(np.int64)


def identity_permutation(t_len):
    return np.arange(t_len, dtype=np.int64)


def check_permutation(perm, t_len):
    """Return the commit error names for a permutation, in code order."""
    perm = np.asarray(perm, dtype=np.int64)
    errors = []
    if perm.shape != (t_len,) or t_len % pkg.LANES:
        return ["COMMIT_ERR_PERM_RANGE"]
    if (perm < 0).any() or (perm >= t_len).any():
        errors.append("COMMIT_ERR_PERM_RANGE")
    banks = np.sort((perm % pkg.BANKS).reshape(-1, pkg.LANES), axis=1)
    if (banks != np.arange(pkg.BANKS)).any():
        errors.append("COMMIT_ERR_PERM_BANK")
    if np.unique(perm).size != t_len or "COMMIT_ERR_PERM_RANGE" in errors:
        errors.append("COMMIT_ERR_PERM_BIJECTION")
    return errors


def error_codes(names):
    return [pkg.COMMIT_ERRORS[name] for name in names]
