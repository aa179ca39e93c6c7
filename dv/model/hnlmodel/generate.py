"""Testbench case generator"""

import argparse
import os

import numpy as np

from . import constants as pkg
from . import dump
from .channel import Channel, front_end, seed_of
from .decoder import CallRecord, Decoder, run_call
from .encoder import encode, pack_bits
from .profile import default_profile, validate
from .taps import build_taps, closest_taps

DEFAULT_OUT = os.path.join("build", "model", "cases")


def _k4j6():
    taps, m, _ = closest_taps(4, 6, seed=0)
    return default_profile(k=4, m=m, j=6, taps=taps, t_len=256, w=4, iv=2, ih=3, crc_len=32, offset=2, scale=11)


def _k3j4():
    taps, m = build_taps(3, 4, seed=0)
    return default_profile(k=3, m=m, j=4, taps=taps, crc_len=24)


# name: (profile, chain length, Eb/N0 dB, early termination, HARQ rounds)
CASES = {
    "default": (lambda: default_profile(), 6, 3.0, False, 1),
    "default_et": (lambda: default_profile(min_sweeps=2), 6, 3.5, True, 1),
    "msc2_minwindow": (lambda: default_profile(msc=2, w=3, t_len=128, crc_len=24), 5, 3.0, False, 1),
    "punctured": (lambda: default_profile(punct_period=4, punct_mask=(0b0111, 0b1101)), 4, 3.5, False, 1),
    "nocrc_et": (lambda: default_profile(crc_len=0, min_sweeps=1), 5, 3.5, True, 1),
    "k4j6": (_k4j6, 4, 3.0, False, 1),
    "k3j4": (_k3j4, 4, 3.0, True, 1),
    "harq": (lambda: default_profile(punct_period=2, punct_mask=(0b01, 0b10)), 4, 1.5, False, 2),
}

ENGINE_CASES = {
    "engine_default": default_profile,
    "engine_k4j6": _k4j6,
    "engine_k3j4": _k3j4,
}


def write_job(prefix, chain_length, early, harq_rounds):
    harq = int(harq_rounds > 1)
    dump.write_words(prefix + ".job", [chain_length, int(early), harq, harq], 32)


def generate_chain(directory, name):
    make_profile, chain_length, ebn0_db, early, harq_rounds = CASES[name]
    profile = make_profile()
    assert not validate(profile), validate(profile)
    prefix = dump.prepare(directory, name)
    print(f"case {name}: L={chain_length}, {ebn0_db} dB, early={early}, HARQ rounds={harq_rounds}")

    # encode
    rng = np.random.default_rng(seed_of(name + "/payload"))
    payload = rng.integers(0, 2, (chain_length, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    dump.write_profile(prefix, profile)
    write_job(prefix, chain_length, early, harq_rounds)
    dump.write_words(prefix + ".payload", pack_bits(payload).reshape(-1), 8)
    dump.write_words(prefix + ".encoded", codeword.packed, 8)

    # transmit, combine and decode
    channel = Channel(ebn0_db, codeword.layout.rate)
    harq = None
    for round_index in range(harq_rounds):
        stream = channel.transmit(codeword.bits, f"{name}/round{round_index}")
        suffix = "" if harq_rounds == 1 else f".round{round_index}"
        dump.write_words(prefix + ".stream" + suffix, stream, 8)
        if harq is not None:
            dump.write_words(prefix + ".harq_in" + suffix, harq, 8)
        decoder_input = front_end(profile, chain_length, stream, harq)
        harq = decoder_input.harq
        if harq_rounds > 1:
            dump.write_words(prefix + ".harq_out" + suffix, harq, 8)
    result = Decoder(profile, chain_length).decode(decoder_input.systematic, decoder_input.parity, early, dump=True)
    dump.write_decode(prefix, profile, result)
    errors = int((result.payload[0] != payload).sum())
    print(f"  {len(result.records)} calls, {errors} payload bit errors, status "
          + " ".join(format(int(word), "08x") for word in result.status[0]))


def generate_engine(directory, name, count=64):
    """Random single calls with extreme values mixed in, as a dump of records."""
    profile = ENGINE_CASES[name]()
    g = profile.geometry
    prefix = dump.prepare(directory, name)
    rng = np.random.default_rng(seed_of(name))
    records = []
    for index in range(count):
        style = index % 4
        if style == 0:
            channel = rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, profile.t_len)
            apriori = rng.integers(-pkg.EXT_MAX, pkg.EXT_MAX + 1, profile.t_len)
            parity = rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, g.n_par)
        else:
            channel = rng.choice([-31, -30, -1, 0, 1, 2, 30, 31], profile.t_len)
            apriori = rng.choice([-63, -62, -1, 0, 1, 62, 63], profile.t_len)
            parity = rng.choice([-31, -1, 0, 0, 1, 31], g.n_par)
        known = np.zeros(profile.t_len, bool)
        if style == 2:
            known[g.subblock >= 1] = True
        if style == 3:
            known[rng.random(profile.t_len) < 0.1] = True
        channel = np.where(known, 0, channel)
        apriori = np.where(known, 0, apriori)
        result = run_call(profile, channel, apriori, known, parity)
        records.append(CallRecord(0, 1, 0, 0, index % 2, channel, apriori, known, parity,
                                  result.extrinsic, result.x_hat, False))
    dump.write_profile(prefix, profile)
    dump.write_calls(prefix + ".calls", profile, records)
    print(f"case {name}: {count} calls")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write model cases for the testbenches.")
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("cases", nargs="*", help="case names (default: all)")
    args = parser.parse_args(argv)
    names = args.cases or list(CASES) + list(ENGINE_CASES)
    for name in names:
        if name in CASES:
            generate_chain(args.out, name)
        elif name in ENGINE_CASES:
            generate_engine(args.out, name)
        else:
            parser.error(f"unknown case {name}")


if __name__ == "__main__":
    main()
