#!/usr/bin/env python3
"""Write the inputs and expected results of the core tests from the model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from hnlmodel import channel, decoder, encoder, taps  # noqa: E402
from hnlmodel import job_model  # noqa: E402
from hnlmodel import constants as pkg  # noqa: E402
from hnlmodel import profile as profiles  # noqa: E402

SUBBLOCKS_MAX = 3


def case_taps(name):
    if name == "mixed_b":
        return taps.build_taps(2, 4, m_max=20, seed=3)
    if name == "limit_a":
        built, m, _ = taps.closest_taps(4, 6, pkg.M_MAX, seed=0)
        return built, m
    if name == "limit_b":
        return taps.build_taps(3, 4, pkg.M_MAX, seed=0)
    return None


# Chosen early-termination profile and the study's operating point
ET_CHOSEN = dict(change_window=1, crc_next=1, first_reverse=1, min_sweeps=1)
ET_EBN0 = 3.741

# name: profile changes, chain length, Eb/N0 in dB, early termination
CASES = {
    "pair_a": (dict(), 6, 3.0, False),
    "pair_b": (dict(), 6, 2.5, False),
    "mixed_a": (dict(w=4, t_len=256, msc=2, iv=2, ih=3, crc_len=24, offset=2, scale=10,
                     punct_period=4, punct_mask=(0b1011, 0b1101)), 5, 4.5, True),
    "mixed_b": (dict(crc_len=0, t_len=320, ih=5, min_sweeps=2), 5, 3.0, True),
    "abort_a": (dict(), 8, 2.5, False),
    "abort_b": (dict(crc_len=32, ih=2), 3, 3.0, False),
    "short_a": (dict(msc=2, w=3, t_len=192, ih=3), 1, 3.0, False),
    "short_b": (dict(msc=2, w=3, t_len=192, ih=3), 2, 5.5, True),
    "limit_a": (dict(k=4, j=6, t_len=1024, w=4, msc=2, ih=2, crc_len=32), 3, 5.5, False),
    "limit_b": (dict(k=3, t_len=672, w=6, msc=2, ih=2, iv=2, crc_len=24, min_sweeps=1), 3, 5.0,
                True),
    "chosen_a": (ET_CHOSEN, 50, ET_EBN0, True),
    "chosen_b": (ET_CHOSEN, 50, ET_EBN0, True),
    "ring_a": (dict(ET_CHOSEN, msc=2, w=3), 8, 4.0, True),
    "ring_b": (dict(ET_CHOSEN, msc=1, w=2), 8, 4.5, True),
    "ring_c": (dict(ET_CHOSEN, msc=2, w=3, t_len=1024, crc_len=24), 4, 4.5, True),
    "ring_d": (dict(ET_CHOSEN, msc=1, w=3), 8, 3.0, True),
    "reverse_off": (ET_CHOSEN, 6, 3.0, False),
    "wide_a": (dict(ET_CHOSEN, t_len=1024, w=4, crc_len=32), 6, 4.0, True),
    "wide_b": (ET_CHOSEN, 12, ET_EBN0, True),
    "verdict_short": (dict(ET_CHOSEN, t_len=32, crc_len=24), 4, 4.5, True),
    "verdict_default": (ET_CHOSEN, 4, 5.0, True),
}


def make_profile(changes, name):
    changes = dict(changes)
    built = case_taps(name)
    if built is not None:
        changes.update(taps=built[0], m=built[1])
    return profiles.default_profile(**changes)


def hex_lines(values, digits):
    mask = (1 << (4 * digits)) - 1
    return "".join(f"{int(v) & mask:0{digits}x}\n" for v in values)


def derived_fields(p):
    g = p.geometry
    groups = p.t_len // pkg.LANES
    sub_start = [(s * groups) // (p.msc + 1) for s in range(p.msc + 1)]
    sub_start += [groups] * (SUBBLOCKS_MAX + 1 - len(sub_start))
    return {
        "steps": g.steps,
        "n_par": g.n_par,
        "groups": groups,
        "sub_start0": sub_start[0],
        "sub_start1": sub_start[1],
        "sub_start2": sub_start[2],
        "sub_start3": sub_start[3],
        "buf_rows": profiles.buffer_rows(p.t_len),
        "crc_len": p.crc_len,
        "payload_bits": p.payload_bits,
        "kept0": int(g.kept_count[0]),
        "kept1": int(g.kept_count[1]),
        "par_words": -(-g.n_par // 32),
    }


def profile_lines(p, length, early):
    fields = {
        "k": p.k, "m": p.m, "j": p.j, "msc": p.msc, "w": p.w, "t_len": p.t_len, "iv": p.iv,
        "ih": p.ih, "min_sweeps": p.min_sweeps, "change_window": p.change_window,
        "crc_next": p.crc_next, "first_reverse": p.first_reverse, "offset": p.offset, "scale": p.scale,
        "punct_period": p.punct_period, "punct_mask0": p.punct_mask[0],
        "punct_mask1": p.punct_mask[1],
        "crc_sel": {0: 0, 16: 1, 24: 2, 32: 3}[p.crc_len],
        "crc_poly": p.crc_poly, "crc_init": p.crc_init,
    }
    for i in range(pkg.K_MAX):
        for t in range(pkg.J_MAX):
            tap = p.taps[i][t] if i < p.k and t < p.j else 0
            fields[f"tap{i}{t}"] = tap
    fields.update(derived_fields(p))
    fields["chain_len"] = length
    fields["early"] = int(early)
    return "".join(f"{name} {value}\n" for name, value in fields.items())


def write_case(out, name):
    changes, length, ebn0, early = CASES[name]
    p = make_profile(changes, name)
    errors = profiles.validate(p)
    if errors:
        raise SystemExit(f"{name}: profile rejected: {errors}")
    rng = np.random.default_rng(channel.seed_of(f"core-{name}-payload"))
    payload = rng.integers(0, 2, (length, p.payload_bits), dtype=np.uint8)
    codeword = encoder.encode(p, payload)
    link = channel.Channel(ebn0, codeword.layout.rate)
    stream = link.transmit(codeword.bits, f"core-{name}-noise")
    fed = channel.front_end(p, length, stream)
    result = decoder.decode(p, fed.systematic, fed.parity, early=early, dump=True)

    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    accesses = job_model.decode_accesses(p, length, result.sweeps[0])
    (folder / "profile.txt").write_text(profile_lines(p, length, early) + f"mem_accesses {accesses}\n")
    (folder / "perm.hex").write_text(hex_lines(p.perm, 3))
    (folder / "sys.hex").write_text(hex_lines(fed.systematic.reshape(-1), 2))
    (folder / "par.hex").write_text(hex_lines(fed.parity.reshape(-1), 2))

    # every call's output per column position: written, x_hat, extrinsic
    words = []
    info = []
    for record in result.records:
        written = ~record.known
        words.extend((written.astype(int) << 8) | ((record.x_hat.astype(int) & written) << 7)
                     | (record.extrinsic.astype(int) & 0x7F))
        info.append(f"{record.target} {record.sweep} {record.column} {record.exchange} "
                    f"{record.component} {int(record.changed)}\n")
    (folder / "calls.hex").write_text(hex_lines(words, 3))
    (folder / "calls.txt").write_text("".join(info))

    # verdicts: what each one read, and the blocks and CRC passes of a stop that meets it
    lines = []
    block_calls = result.calls[0].tolist()
    block_passes = (result.crc[0] == pkg.BLK_CRC_PASS).tolist()
    for verdict in result.verdicts or []:
        blocks, passes = job_model.stopped_decode(block_calls, block_passes, verdict.calls)
        lines.append(f"{verdict.target} {verdict.sweep} {verdict.calls} {int(verdict.target_pass)} "
                     f"{int(verdict.next_checked)} {int(verdict.next_pass)} {verdict.stop} {blocks} {passes}\n")
    (folder / "verdicts.txt").write_text("".join(lines))

    # blocks: status words and packed payload bytes
    status = result.status[0]
    (folder / "status.hex").write_text(hex_lines(status, 8))
    packed = encoder.pack_bits(result.payload[0])
    (folder / "payload.hex").write_text(hex_lines(packed.reshape(-1), 2))
    errors = int((result.payload[0] != payload).sum())
    print(f"{name}: L={length} T={p.t_len} C={p.crc_len} calls={len(result.records)} "
          f"sweeps={result.sweeps[0].tolist()} stop={result.stop[0].tolist()} "
          f"crc={result.crc[0].tolist()} residual bit errors={errors}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("cases", nargs="*", default=list(CASES))
    args = parser.parse_args()
    for name in args.cases:
        write_case(args.out, name)


if __name__ == "__main__":
    main()
