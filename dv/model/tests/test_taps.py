"""Tap set tests"""

import pytest

from hnlmodel import DEFAULT_TAPS, build_taps, check_tap_set, closest_taps, default_profile, is_self_orthogonal


def checks_of(profile, stream, step):
    """Members (stream, step) of the J checks that hold one information bit."""
    members = []
    for b in profile.taps[stream][:profile.j]:
        n = step + b
        members.append({(s, n - d) for s in range(profile.k) for d in profile.taps[s][:profile.j]})
    return members


def orthogonal_by_checks(profile):
    """No bit other than the decoded one sits in two of its J checks."""
    step = profile.m + 1
    for stream in range(profile.k):
        seen = {}
        for check in checks_of(profile, stream, step):
            for bit in check - {(stream, step)}:
                seen[bit] = seen.get(bit, 0) + 1
        if max(seen.values()) > 1:
            return False
    return True


def test_default_taps_pass():
    print("default tap set", DEFAULT_TAPS)
    assert check_tap_set(2, 13, 4, DEFAULT_TAPS) == []
    assert is_self_orthogonal(DEFAULT_TAPS)
    assert orthogonal_by_checks(default_profile())


@pytest.mark.parametrize("k,j", [(1, 4), (2, 4), (3, 4), (4, 4), (1, 6), (2, 6), (3, 6)])
def test_constructor(k, j):
    taps, m = build_taps(k, j, seed=3)
    print(f"k={k} J={j}: m={m} taps={taps}")
    assert m <= 63
    assert check_tap_set(k, m, j, taps) == []
    assert build_taps(k, j, seed=3) == (taps, m)
    profile = default_profile(k=k, m=m, j=j, taps=taps)
    assert orthogonal_by_checks(profile)


def test_k4_j6_has_no_orthogonal_set_below_64():
    # four 6-mark rulers with disjoint differences need a largest mark of 64
    with pytest.raises(ValueError):
        build_taps(4, 6, seed=0)
    taps, m, violations = closest_taps(4, 6, seed=0)
    print(f"k=4 J=6: m={m}, repeated differences {violations}")
    assert m <= 63
    assert check_tap_set(4, m, 6, taps) == ["NOT_SELF_ORTHOGONAL"]
    assert 0 < len(violations) <= 4


def test_checker_finds_faults():
    assert check_tap_set(1, 8, 4, [(0, 1, 2, 3)]) == ["NOT_SELF_ORTHOGONAL"]
    assert check_tap_set(2, 13, 4, [(0, 1, 3, 7), (0, 2, 7, 13)]) == ["NOT_SELF_ORTHOGONAL"]
    assert check_tap_set(2, 12, 4, DEFAULT_TAPS) == ["COMMIT_ERR_TAP_RANGE"]
    assert check_tap_set(2, 13, 4, [(0, 3, 3, 12), (0, 2, 7, 13)]) == ["COMMIT_ERR_TAP_REPEAT"]
    assert check_tap_set(5, 13, 4, DEFAULT_TAPS) == ["COMMIT_ERR_K"]
    assert check_tap_set(2, 13, 5, DEFAULT_TAPS) == ["COMMIT_ERR_J"]
    assert not orthogonal_by_checks(default_profile(taps=[(0, 1, 3, 7), (0, 2, 7, 13)]))
