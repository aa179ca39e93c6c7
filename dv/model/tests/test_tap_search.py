"""Tap set search tests"""

import itertools
import pathlib
import shutil
import subprocess

import pytest

from hnlmodel import DEFAULT_TAPS, is_self_orthogonal
from hnlmodel.taps import tap_differences

SOURCE = pathlib.Path(__file__).resolve().parents[1] / "studies" / "tap_search.c"

# Smallest scopes of k rows of J marks with distinct differences (OEIS A234943)
SMALLEST_SCOPES = [(1, 4, 6), (1, 5, 11), (1, 6, 17), (2, 4, 13), (3, 4, 19), (4, 4, 24),
                   (2, 6, 34), (3, 6, 49)]


@pytest.fixture(scope="module")
def search(tmp_path_factory):
    compiler = shutil.which("cc")
    assert compiler, "cc not found, the tap search cannot be built"
    binary = tmp_path_factory.mktemp("tap_search") / "tap_search"
    subprocess.run([compiler, "-O2", "-Wall", "-Werror", "-o", str(binary), str(SOURCE)], check=True)
    return binary


def run_search(binary, k, j, m, all_sets=False):
    """Return the sets and the verdict printed by one search."""
    command = [str(binary), str(k), str(j), str(m)] + (["--all"] if all_sets else [])
    output = subprocess.run(command, check=True, capture_output=True, text=True, timeout=60).stdout
    sets, verdict, nodes = [], None, None
    for line in output.splitlines():
        label, _, rest = line.partition(":")
        if label in ("set", "found"):
            sets.append(tuple(tuple(int(tap) for tap in row.split()) for row in rest.split("|")))
        elif label == "verdict":
            verdict = rest.strip()
        elif label == "nodes":
            nodes = int(rest)
        elif label not in ("search", "progress", "cpu time"):
            raise AssertionError(f"unparsed line from the search: {line!r}")
    assert verdict is not None and nodes is not None, output
    print(f"k={k} J={j} m={m}: {verdict}, {len(sets)} sets, {nodes} nodes")
    return sets, verdict


# Smallest scopes found by a plain search of every row combination
PLAIN_CASES = [(1, 4), (1, 5), (1, 6), (2, 3), (3, 3), (4, 3), (2, 4), (3, 4), (2, 5)]

# Shortest Golomb rulers by number of marks
GOLOMB_LENGTHS = {4: 6, 5: 11, 6: 17}


def smallest_by_search(binary, k, j):
    """Smallest m at which the search finds a set, with no set at every m below."""
    for m in range(j - 1, 128):
        sets, verdict = run_search(binary, k, j, m)
        if sets:
            assert verdict == f"set found for m <= {m}"
            return m, sets[0]
        assert verdict == f"no set exists for m <= {m}"
    raise AssertionError(f"no set found for k={k} J={j} up to m=127")


def plain_smallest(k, j):
    """Smallest m by trying every combination of k rows, without the model or the search.

    Each row starts at 0, which changes none of its differences and raises no tap.
    Both mirror images of every row are tried, and every combination of rows once.
    """
    m = j - 1
    while True:
        rows = []
        for inner in itertools.combinations(range(1, m + 1), j - 1):
            marks = (0,) + inner
            differences = [b - a for a, b in itertools.combinations(marks, 2)]
            if len(set(differences)) == len(differences):
                rows.append(sum(1 << difference for difference in differences))

        # take rows in index order, each disjoint from the union so far
        def pick(union, first, left):
            if not left:
                return True
            return any(not rows[index] & union and pick(union | rows[index], index + 1, left - 1)
                       for index in range(first, len(rows)))

        if pick(0, 0, k):
            return m
        m += 1


def canonical(taps):
    """Start each row at 0, take the mirror image with the smaller first gap, longest row first."""
    rows = []
    for delays in taps:
        marks = [tap - min(delays) for tap in sorted(delays)]
        mirror = [marks[-1] - tap for tap in reversed(marks)]
        rows.append(tuple(min(marks, mirror, key=lambda row: row[1])))
    return tuple(sorted(rows, key=lambda row: -row[-1]))


def every_set(k, j, m):
    """Every canonical set, from all combinations of rulers."""
    rulers = []
    for length in range(j - 1, m + 1):
        for inner in itertools.combinations(range(1, length), j - 2):
            marks = (0,) + inner + (length,)
            if marks[1] < length - marks[-2] and is_self_orthogonal([marks]):
                rulers.append((marks, sum(1 << difference for difference in tap_differences(marks))))
    found = set()

    # extend by later rulers only, dropping a branch at its first shared difference
    def extend(chosen, union, first):
        if len(chosen) == k:
            found.add(canonical(chosen))
            return
        for index in range(first, len(rulers)):
            marks, mask = rulers[index]
            if not union & mask:
                extend(chosen + [marks], union | mask, index + 1)

    extend([], 0, 0)
    return found


@pytest.mark.parametrize("k,j,m", SMALLEST_SCOPES)
def test_smallest_scope(search, k, j, m):
    sets, verdict = run_search(search, k, j, m - 1)
    assert not sets and verdict == f"no set exists for m <= {m - 1}"
    sets, verdict = run_search(search, k, j, m)
    assert len(sets) == 1 and verdict == f"set found for m <= {m}"
    assert is_self_orthogonal(sets[0])
    assert max(row[-1] for row in sets[0]) <= m


def test_golomb_rulers_of_six_marks(search):
    sets, verdict = run_search(search, 1, 6, 17, all_sets=True)
    assert verdict == "4 sets for m <= 17"
    assert sorted(sets) == [((0, 1, 4, 10, 12, 17),), ((0, 1, 4, 10, 15, 17),),
                            ((0, 1, 8, 11, 13, 17),), ((0, 1, 8, 12, 14, 17),)]


def test_default_taps_found(search):
    sets, _ = run_search(search, 2, 4, 13, all_sets=True)
    print("default taps as found:", canonical(DEFAULT_TAPS))
    assert canonical(DEFAULT_TAPS) in sets


@pytest.mark.parametrize("k,j,m", [(1, 4, 9), (1, 6, 19), (2, 4, 15), (2, 5, 23), (3, 4, 21), (4, 4, 25)])
def test_every_set_listed_once(search, k, j, m):
    sets, verdict = run_search(search, k, j, m, all_sets=True)
    assert len(sets) == len(set(sets))
    assert all(canonical(taps) == taps for taps in sets)
    expected = every_set(k, j, m)
    print(f"k={k} J={j} m={m}: {len(expected)} sets from every combination")
    assert set(sets) == expected
    assert verdict == f"{len(expected)} sets for m <= {m}"


@pytest.mark.parametrize("k,j", PLAIN_CASES)
def test_smallest_scope_against_plain_search(search, k, j):
    m, found = smallest_by_search(search, k, j)
    expected = plain_smallest(k, j)
    print(f"k={k} J={j}: smallest m {m} by the search, {expected} by the plain search")
    assert m == expected
    if k == 1:
        assert m == GOLOMB_LENGTHS[j]

    # check the set found without the model
    differences = [b - a for row in found for a, b in itertools.combinations(sorted(row), 2)]
    assert len(found) == k and all(len(row) == j and min(row) == 0 for row in found)
    assert len(set(differences)) == len(differences) and max(max(row) for row in found) == m
