"""Text dumps for testbenches"""

import os

import numpy as np

from . import constants as pkg

PROFILE_FIELDS = ("k", "m", "j", "taps", "msc", "w", "t_len", "iv", "ih", "min_sweeps", "offset", "scale",
                  "punct_period", "punct_mask", "crc_len", "crc_poly", "crc_init")


def hex_field(value, width):
    return format(int(value) & ((1 << width) - 1), "0{}x".format(-(-width // 4)))


def profile_words(profile):
    words = []
    for name in PROFILE_FIELDS:
        value = getattr(profile, name)
        if name == "taps":
            for generator in range(pkg.K_MAX):
                delays = profile.taps[generator] if generator < profile.k else ()
                words += [delays[i] if i < len(delays) and i < profile.j else 0 for i in range(pkg.J_MAX)]
        elif name == "punct_mask":
            words += list(value)
        else:
            words.append(value)
    return words


def write_words(path, values, width):
    with open(path, "w") as out:
        for value in values:
            out.write(hex_field(value, width) + "\n")


def write_profile(prefix, profile):
    write_words(prefix + ".profile", profile_words(profile), 32)
    write_words(prefix + ".perm", profile.perm, pkg.PERM_W)


def write_calls(path, profile, records):
    """Write call records: a header line, T position lines, N parity lines each."""
    g = profile.geometry
    with open(path, "w") as out:
        for record in records:
            out.write(" ".join([hex_field(record.target, 16), hex_field(record.sweep, 4),
                                hex_field(record.column, 17), hex_field(record.exchange, 4),
                                hex_field(record.component, 1), hex_field(record.changed, 1),
                                hex_field(profile.t_len, 11), hex_field(g.n_par, 11)]) + "\n")
            for position in range(profile.t_len):
                out.write(" ".join([hex_field(record.known[position], 1),
                                    hex_field(record.channel[position], pkg.LLR_W),
                                    hex_field(record.apriori[position], pkg.EXT_W),
                                    hex_field(record.extrinsic[position], pkg.EXT_W),
                                    hex_field(record.x_hat[position], 1)]) + "\n")
            for step in range(g.n_par):
                out.write(hex_field(record.parity[step], pkg.LLR_W) + "\n")


def read_calls(path):
    """Read call records back as dictionaries of integer arrays (signed fields sign-extended)."""
    def signed(value, width):
        return value - (1 << width) if value >> (width - 1) else value

    records = []
    with open(path) as source:
        lines = [line.split() for line in source if line.strip()]
    index = 0
    while index < len(lines):
        header = [int(x, 16) for x in lines[index]]
        t_len, n_par = header[6], header[7]
        body = np.array([[int(x, 16) for x in line] for line in lines[index + 1:index + 1 + t_len]], np.int64)
        parity = np.array([int(line[0], 16) for line in lines[index + 1 + t_len:index + 1 + t_len + n_par]])
        sign = np.vectorize(signed)
        records.append({
            "target": header[0], "sweep": header[1], "column": header[2], "exchange": header[3],
            "component": header[4], "changed": header[5],
            "known": body[:, 0].astype(bool), "channel": sign(body[:, 1], pkg.LLR_W),
            "apriori": sign(body[:, 2], pkg.EXT_W), "extrinsic": sign(body[:, 3], pkg.EXT_W),
            "x_hat": body[:, 4], "parity": sign(parity, pkg.LLR_W),
        })
        index += 1 + t_len + n_par
    return records


def write_decode(prefix, profile, result, chain=0):
    """Write the output payload bytes, block status words and the call dump of a decode."""
    payload = np.packbits(result.payload[chain].astype(np.uint8), axis=-1, bitorder="little")
    write_words(prefix + ".output", payload.reshape(-1), 8)
    write_words(prefix + ".status", result.status[chain], 32)
    if result.records is not None:
        write_calls(prefix + ".calls", profile, result.records)


def prepare(directory, name):
    os.makedirs(directory, exist_ok=True)
    return os.path.join(directory, name)


def beat_words(records, t_len):
    """Engine output beats of every call as hex text: written, then x_hat, then 7-bit
    extrinsics, lane 0 lowest in each field."""
    lanes = pkg.LANES
    groups = t_len // lanes
    written = ~np.array([record.known for record in records], bool).reshape(-1, groups, lanes)
    x_hat = np.array([record.x_hat for record in records], np.uint8).reshape(-1, groups, lanes) & written
    extrinsic = np.array([record.extrinsic for record in records], np.int64).reshape(-1, groups, lanes)
    ext_bits = (extrinsic[..., None] >> np.arange(pkg.EXT_W)) & 1
    bits = np.concatenate([ext_bits.reshape(len(records), groups, -1), x_hat, written], axis=-1)
    packed = np.packbits(bits.astype(np.uint8), axis=-1, bitorder="little")[..., ::-1]
    return [[bytes(packed[call, group]).hex() for group in range(groups)] for call in range(len(records))]


# Text of the call files already written, by the call lists they came from
_JOB_TEXT = {}


def write_job_calls(path, variants):
    """Write every call's output beats of one decode job, for each profile it may run with.

    The file holds hex words: the variant count and groups per call, then per variant
    the call count, and per call its component, target, column and beats.
    """
    groups = {profile.t_len for profile, _ in variants}
    if len(groups) != 1:
        raise ValueError("the variants of one job must share T")
    t_len = groups.pop()
    key = tuple(id(records) for _, records in variants)
    if key not in _JOB_TEXT:
        lines = [f"{len(variants):x} {t_len // pkg.LANES:x}"]
        for _, records in variants:
            lines.append(f"{len(records):x}")
            for record, beats in zip(records, beat_words(records, t_len) if records else []):
                lines.append(f"{record.component:x} {record.target:x} {record.column:x}")
                lines += beats

        # Keep the call lists alive, so that their ids stay theirs
        _JOB_TEXT[key] = (variants, "\n".join(lines) + "\n")
    with open(path, "w") as out:
        out.write(_JOB_TEXT[key][1])
