"""Permutation tests"""

import numpy as np
import pytest

from hnlmodel import check_permutation, column_sources, default_profile, make_permutation
from hnlmodel.permutation import error_codes


@pytest.mark.parametrize("t_len", range(16, 1025, 16))
def test_every_length_is_bank_safe(t_len):
    for seed in (0, 7):
        perm = make_permutation(t_len, seed)
        assert check_permutation(perm, t_len) == []
        assert np.array_equal(perm, make_permutation(t_len, seed))


def test_error_codes():
    perm = make_permutation(64, 5)
    print("codes", error_codes(["COMMIT_ERR_PERM_RANGE", "COMMIT_ERR_PERM_BANK", "COMMIT_ERR_PERM_BIJECTION"]))

    # swap inside a group keeps every rule
    swapped = perm.copy()
    swapped[[0, 1]] = swapped[[1, 0]]
    assert check_permutation(swapped, 64) == []

    # swap across groups between different banks breaks the bank rule only
    across = perm.copy()
    other = next(x for x in range(16, 32) if across[x] % 16 != across[0] % 16)
    across[[0, other]] = across[[other, 0]]
    assert check_permutation(across, 64) == ["COMMIT_ERR_PERM_BANK"]

    # duplicate of an entry with the same bank in another group
    duplicate = perm.copy()
    twin = next(x for x in range(16, 32) if duplicate[x] % 16 == duplicate[0] % 16)
    duplicate[twin] = duplicate[0]
    assert check_permutation(duplicate, 64) == ["COMMIT_ERR_PERM_BIJECTION"]

    # entry out of range
    high = perm.copy()
    high[3] = 64 + high[3] % 16
    assert check_permutation(high, 64)[0] == "COMMIT_ERR_PERM_RANGE"
    assert error_codes(check_permutation(high, 64))[0] == 16


def test_each_bit_once_per_component():
    profile = default_profile(msc=2, w=4, t_len=400)
    chain_length = 7
    block, bit = column_sources(profile, chain_length)
    for component in range(2):
        live = block[component] >= 0
        pairs = block[component][live] * profile.t_len + bit[component][live]
        counts = np.bincount(pairs, minlength=chain_length * profile.t_len)
        print(f"component {component}: {live.sum()} live positions")
        assert (counts == 1).all()
