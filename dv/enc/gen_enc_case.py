#!/usr/bin/env python3
"""Write encoder test cases: profile, job, payload and the model's transmission stream."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "model"))

from hnlmodel import constants as pkg  # noqa: E402
from hnlmodel import encoder, taps  # noqa: E402
from hnlmodel.profile import buffer_rows, default_profile, validate  # noqa: E402

CRC_SEL = {0: 0, 16: 1, 24: 2, 32: 3}
STATUS = {"OK": 0, "PROFILE_EMPTY": 1, "LENGTH_ERROR": 2, "BUS_ERROR": 3, "ABORTED": 4,
          "RESET": 0xFF}
STOP = {"none": 0, "abort": 1, "bus": 2}
NONE = 0xFFFFFFFF


def case_list():
    """Each case: name, profile changes, chain length and test options."""
    k3_taps, k3_m = taps.build_taps(3, 6)
    k4_taps, k4_m = taps.build_taps(4, 4)
    k1_taps, k1_m = taps.build_taps(1, 4)
    j6_taps, j6_m = taps.build_taps(2, 6)
    k3j4_taps, k3j4_m = taps.build_taps(3, 4)
    k4j6_taps, k4j6_m, _ = taps.closest_taps(4, 6, seed=0)
    return [
        ("default", {}, 12, {}),
        ("crc0", {"crc_len": 0}, 6, {}),
        ("crc32", {"crc_len": 32}, 6, {}),
        ("crc24", {"crc_len": 24}, 6, {"stall": 50}),
        ("msc2", {"msc": 2}, 7, {}),
        ("k3_long_tail", {"k": 3, "j": 6, "m": k3_m, "taps": k3_taps}, 5, {}),
        ("k4_t1024", {"k": 4, "j": 4, "m": k4_m, "taps": k4_taps, "t_len": 1024, "msc": 2,
                      "crc_len": 32}, 4, {}),
        ("k1_t64", {"k": 1, "j": 4, "m": k1_m, "taps": k1_taps, "t_len": 64}, 8, {}),
        ("j6_punct5", {"j": 6, "m": j6_m, "taps": j6_taps, "t_len": 256, "punct_period": 5,
                       "punct_mask": (0b10110, 0b01101)}, 6, {}),
        ("punct3", {"punct_period": 3, "punct_mask": (0b011, 0b101)}, 8, {}),
        ("lower_erased", {"punct_mask": (0xFFFFFFFF, 0)}, 5, {}),
        ("no_parity", {"msc": 2, "punct_mask": (0, 0)}, 4, {}),
        ("t32_short_groups", {"t_len": 32}, 10, {"stall": 0, "latency": 4}),
        ("t48_msc2_crc32", {"t_len": 48, "msc": 2, "w": 3, "crc_len": 32}, 5, {}),
        ("single_block", {"msc": 2}, 1, {}),
        ("k3_msc2_crc24_punct7", {"k": 3, "j": 4, "m": k3j4_m, "taps": k3j4_taps, "msc": 2,
                                  "crc_len": 24, "punct_period": 7,
                                  "punct_mask": (0b1011011, 0b0110101)}, 5, {"exact_out": 1}),
        ("k4_punct32", {"k": 4, "j": 4, "m": k4_m, "taps": k4_taps, "t_len": 512,
                        "punct_period": 32, "punct_mask": (0x9E3779B9, 0x7F4A7C15)}, 4, {}),
        ("many_short_columns", {"t_len": 32}, 100, {"latency": 300, "stall": 20}),
        ("throughput", {}, 64, {"latency": 200, "stall": 30, "rate_check": 1}),
        ("throughput_ideal", {}, 64, {"latency": 200, "stall": 0, "rate_check": 1}),
        ("short_input", {}, 6, {"in_short": 1, "expect": "LENGTH_ERROR"}),
        ("short_output", {}, 6, {"out_short": 1, "expect": "LENGTH_ERROR"}),
        ("empty_profile", {}, 6, {"empty": 1, "expect": "PROFILE_EMPTY"}),
        ("abort", {}, 20, {"stop": "abort", "stop_at": 400, "expect": "ABORTED"}),
        ("abort_at_start", {}, 6, {"stop": "abort", "stop_at": 1, "expect": "ABORTED"}),
        ("stop_bus", {"msc": 2}, 20, {"stop": "bus", "stop_at": 500, "expect": "BUS_ERROR"}),
        ("read_error", {}, 12, {"read_error": 5, "expect": "BUS_ERROR"}),
        ("write_error", {}, 12, {"write_error": 3, "expect": "BUS_ERROR"}),
        ("reset_mid_job", {}, 12, {"reset_at": 300, "expect": "RESET"}),
        ("after_reset", {"crc_len": 24, "msc": 2}, 9, {}),
        ("k4_j6_whole_beat_column", {"k": 4, "j": 6, "m": k4j6_m, "taps": k4j6_taps, "t_len": 256, "w": 4,
                                     "iv": 2, "ih": 3, "crc_len": 32}, 2, {"out_offset": 13}),
        ("whole_beat_columns", {"t_len": 256, "punct_period": 16, "punct_mask": (0xDFFF, 0xF6FF)}, 3,
         {"exact_out": 1}),
    ]


def hex_lines(values, width):
    return "".join(f"{int(v):0{width}x}\n" for v in values)


def write_case(directory, index, name, changes, chain_length, options):
    profile = default_profile(**changes)
    errors = validate(profile)
    if errors:
        raise SystemExit(f"case {name}: profile fails commit: {errors}")
    g = profile.geometry
    rng = np.random.default_rng(1000 + index)

    # Payload and the model's stream
    payload = rng.integers(0, 2, (chain_length, profile.payload_bits), dtype=np.uint8)
    codeword = encoder.encode(profile, payload)
    stream = codeword.packed
    payload_bytes = profile.payload_bits // 8
    packed_input = np.packbits(payload, axis=-1, bitorder="little").reshape(-1)
    assert packed_input.size == chain_length * payload_bytes
    assert stream.size == -(-codeword.layout.stream_length // 8)

    in_len = packed_input.size - options.get("in_short", 0)
    slack = 0 if options.get("out_short") or options.get("exact_out") else 5
    out_len = stream.size - options.get("out_short", 0) + slack

    case = directory / f"{index:02d}_{name}"
    case.mkdir(parents=True, exist_ok=True)
    tap_table = np.zeros((pkg.K_MAX, pkg.J_MAX), np.int64)
    for i in range(profile.k):
        tap_table[i, :profile.j] = profile.taps[i][:profile.j]
    (case / "taps.hex").write_text(hex_lines(tap_table.reshape(-1), 2))
    (case / "perm.hex").write_text(hex_lines(profile.perm, 3))
    (case / "input.hex").write_text(hex_lines(packed_input, 2))
    (case / "expected.hex").write_text(hex_lines(stream, 2))

    fields = {
        "k": profile.k,
        "m": profile.m,
        "j": profile.j,
        "msc": profile.msc,
        "w": profile.w,
        "t_len": profile.t_len,
        "iv": profile.iv,
        "ih": profile.ih,
        "min_sweeps": profile.min_sweeps,
        "offset": profile.offset,
        "scale": profile.scale,
        "punct_period": profile.punct_period,
        "mask0": profile.punct_mask[0],
        "mask1": profile.punct_mask[1],
        "crc_sel": CRC_SEL[profile.crc_len],
        "crc_poly": profile.crc_poly,
        "crc_init": profile.crc_init,
        "steps": g.steps,
        "n_par": g.n_par,
        "groups": g.groups,
        "buf_rows": buffer_rows(profile.t_len),
        "crc_len": profile.crc_len,
        "payload_bits": profile.payload_bits,
        "kept0": int(g.kept_count[0]),
        "kept1": int(g.kept_count[1]),
        "par_words": -(-g.n_par // 32),
        "empty": options.get("empty", 0),
        "profile_index": index % 8,
        "job_id": index % 32,
        "chain_len": chain_length,
        "in_addr": 0x1_0000_0003 + 0x40 * index,
        "out_addr": 0x2_0000_0000 + options.get("out_offset", 5) + 0x20 * index,
        "in_len": in_len,
        "out_len": out_len,
        "in_bytes": packed_input.size,
        "stream_bytes": stream.size,
        "latency": options.get("latency", 20),
        "stall": options.get("stall", 30),
        "stop": STOP[options.get("stop", "none")],
        "stop_at": options.get("stop_at", 0),
        "reset_at": options.get("reset_at", 0),
        "read_error": options.get("read_error", NONE),
        "write_error": options.get("write_error", NONE),
        "expect": STATUS[options.get("expect", "OK")],
        "rate_check": options.get("rate_check", 0),
    }
    for s in range(pkg.MSC_MAX + 2):
        start = g.sub_start[s] if s < len(g.sub_start) else profile.t_len
        fields[f"sub{s}"] = start // pkg.LANES
    lines = [f"{key} {value:x}\n" for key, value in fields.items()]
    (case / "case.txt").write_text("".join(lines) + "end 0\n")
    return case, len(stream)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="folder for the cases")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    names = []
    for index, (name, changes, chain_length, options) in enumerate(case_list()):
        case, size = write_case(args.out, index, name, changes, chain_length, options)
        names.append(str(case))
        print(f"gen_enc_case: {case.name}: L={chain_length}, {size} stream bytes")
    (args.out / "list.txt").write_text("".join(f"{name}\n" for name in names))
    print(f"gen_enc_case: {len(names)} cases in {args.out}")


if __name__ == "__main__":
    main()
