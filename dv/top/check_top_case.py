#!/usr/bin/env python3
"""Judge what a top-level run recorded: bounded job outcomes, ordering and timing"""

import argparse
import json
from itertools import accumulate
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from hnlmodel import job_model as jm  # noqa: E402

# Cycles an interrupt may take to follow the event that raises it
IRQ_SLACK = 16

HEX_DIGITS = "0123456789abcdefABCDEF"


def access_problems(record, expected, job):
    """A decode record that did not complete: its memory access count.

    A record with the expected code of an exact job (a length error, say) matches
    the model. A job that stopped did part of its full run, so its count is at
    most the model's count for the whole job.
    """
    if job["exact"] and record.code == expected.code:
        if record.mem_accesses != expected.mem_accesses:
            return [f"{record.mem_accesses} memory accesses, expected {expected.mem_accesses}"]
    elif record.mem_accesses > expected.mem_accesses:
        return [f"{record.mem_accesses} memory accesses, more than the whole job's {expected.mem_accesses}"]
    return []


def describe_status(word):
    fields = jm.pkg.status_fields(word)
    return f"CRC {fields['crc']}, stop {fields['stop']}, {fields['sweeps']} sweeps, {fields['calls']} calls"


def number(word, base=10):
    """A decimal or hex field of the record. An X or Z that the simulator wrote, or any
    other digit outside the base, fails the read instead of becoming a value."""
    digits = HEX_DIGITS if base == 16 else "0123456789"
    body = word[1:] if base == 10 and word.startswith("-") else word
    if not body or any(c not in digits for c in body):
        raise ValueError(f"unknown or malformed value {word!r}")
    return int(word, base)


def hex_bytes(word):
    if len(word) % 2 or any(c not in HEX_DIGITS for c in word):
        raise ValueError(f"unknown or malformed digit in {word!r}")
    return bytes.fromhex(word)


class Observed:
    def __init__(self, path):
        self.events = []
        self.strobed = []
        self.dumps = {}
        self.marks = {}
        self.slots = []
        self.calls = []
        self.slot_details = []
        self.registers = []
        self.end = None
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                kind = words[0]
                if kind in ("AR", "AW"):
                    self.events.append((kind, number(words[1]), number(words[2]), number(words[3], 16),
                                        number(words[4]), 0))
                elif kind == "R":
                    self.events.append((kind, number(words[1]), number(words[2]), number(words[3], 16),
                                        number(words[4]), number(words[5])))
                elif kind == "B":
                    self.events.append((kind, number(words[1]), number(words[2]), number(words[3], 16),
                                        number(words[4]), number(words[5])))
                    self.strobed.append((number(words[1]), number(words[5]), number(words[6], 16),
                                         number(words[7], 16) + 1))
                elif kind == "IRQ":
                    self.events.append((kind, number(words[1]), number(words[2]), 0, 0, number(words[3])))
                elif kind == "MEM":
                    tag, addr = words[2], number(words[3], 16)
                    data = hex_bytes(words[5]) if len(words) > 5 else b""
                    if len(data) != number(words[4]):
                        raise ValueError(f"memory dump of {len(data)} bytes, {words[4]} announced")
                    memory = self.dumps.setdefault(tag, {})
                    for offset, value in enumerate(data):
                        memory[addr + offset] = value
                elif kind == "MARK":
                    self.marks[" ".join(words[2:])] = number(words[1])
                elif kind == "SLOT":
                    self.slots.append((number(words[1]), number(words[2]), number(words[3]), words[4],
                                       number(words[5], 16)))
                    self.slot_details.append(self.slots[-1] + (tuple(number(word) for word in words[6:]),))
                elif kind == "CALL":
                    self.calls.append(tuple(number(word) for word in words[1:6]) + (number(words[6], 16),)
                                      + tuple(number(word) for word in words[7:10]))
                elif kind == "END":
                    self.end = number(words[1])
                elif kind == "REG":
                    # Cycle, name, address, data and response; the name may hold spaces
                    self.registers.append((number(words[1]), " ".join(words[2:-3]), number(words[-3], 16),
                                           number(words[-2], 16), number(words[-1])))
                else:
                    raise ValueError(f"unparsed line: {line.strip()}")

    def of(self, kind):
        return [event for event in self.events if event[0] == kind]

    def irq_rises(self, line):
        return [cycle for kind, cycle, q, _, _, level in self.events if kind == "IRQ" and q == line and level == 1]


def overlaps(addr, beats, lo, count):
    return addr < lo + count and lo < addr + 32 * beats


class Checker:
    def __init__(self, observed, jobs):
        self.observed = observed
        self.jobs = jobs
        self.labels = {}
        self.passed = 0
        self.failed = 0

    def result(self, name, ok, detail=""):
        if ok:
            self.passed += 1
            print(f"check {name}: pass{(' (' + detail + ')') if detail else ''}")
        else:
            self.failed += 1
            print(f"check {name}: FAIL {detail}")

    # -- bounded job outcomes -------------------------------------------------

    def job(self, job):
        name = f"job{job['index']} queue {job['queue']} entry {job['ring_idx']}"
        dump = self.observed.dumps.get(f"job{job['index']}")
        if dump is None:
            self.result(name, False, "no dump of the job's memory was recorded")
            return
        if job["variants"]:
            self.variant_job(name, job, dump)
            return
        problems = []

        def bytes_of(region):
            count = len(region["expected"]) // 2
            try:
                return bytes(dump[region["addr"] + i] for i in range(count))
            except KeyError:
                problems.append(f"region at {region['addr']:#x} not dumped")
                return None

        def state(region):
            data = bytes_of(region)
            if data is None:
                return "missing"
            expected, original = bytes.fromhex(region["expected"]), bytes.fromhex(region["original"])
            if data == expected:
                return "written"
            if data == original:
                return "untouched"
            if all(b in (e, o) for b, e, o in zip(data, expected, original)):
                return "partial"
            return "wrong"

        expected_record = jm.Record.from_bytes(bytes.fromhex(job["record"]))
        record = None
        if job["record_written"]:
            data = bytes([dump.get(job["record_addr"] + i, -1) & 0xFF for i in range(jm.CPL_BYTES)])
            record = jm.Record.from_bytes(data)
            if int.from_bytes(data[0x18:0x20], "little") != 0:
                problems.append("reserved record words are not 0")
            for field in ("ring_idx", "tag", "op"):
                if getattr(record, field) != getattr(expected_record, field):
                    problems.append(f"record {field} {getattr(record, field):#x}, expected "
                                    f"{getattr(expected_record, field):#x}")
            if record.code not in job["codes"]:
                problems.append(f"record status {record.code}, allowed {job['codes']}")

        decode = job["op"] == jm.OP_DECODE
        payloads, statuses = job["payload"], job["status"]
        if record is not None and record.code == jm.JOB_OK:
            # The whole job ran: everything exact
            if record != expected_record:
                problems.append(f"record {record}, expected {expected_record}")
            for region in payloads + statuses + [job["stream"], job["harq"]]:
                if region is not None and state(region) != "written":
                    problems.append(f"region at {region['addr']:#x} is {state(region)}, expected written")
        elif decode:
            states = [(state(p), state(s)) for p, s in zip(payloads, statuses)]
            if record is not None:
                done = record.blocks
            else:
                done = next((t for t, pair in enumerate(states) if pair != ("written", "written")), len(states))
            aborted = record is not None and record.code == jm.JOB_ABORTED
            if not job["blocks_min"] <= done <= job["blocks_max"]:
                problems.append(f"{done} blocks, allowed {job['blocks_min']}..{job['blocks_max']}")
            for t, (payload, status) in enumerate(states):
                if t < done:
                    ok = payload == status == "written"
                elif t == done:
                    ok = payload in ("written", "untouched", "partial") and (
                        status == "untouched" or (not aborted and status == "written"))
                else:
                    ok = payload == status == "untouched"
                if not ok:
                    problems.append(f"block {t}: payload {payload}, status {status} with {done} blocks done")
            if record is not None:
                calls = job["block_calls"]
                passes = sum(job["block_crc_pass"][:done])
                if record.crc_passes != passes:
                    problems.append(f"{record.crc_passes} CRC passes, expected {passes}")
                # A block is written while the next window runs, so a stop can fall one window later
                low, high = sum(calls[:done]), sum(calls[:done + 2])
                if not low <= record.calls <= high:
                    problems.append(f"{record.calls} calls, allowed {low}..{high}")
                problems += access_problems(record, expected_record, job)
            if job["harq"] is not None and state(job["harq"]) == "wrong":
                problems.append("HARQ output holds bytes that are neither expected nor original")
        else:
            stream = job["stream"]
            data = bytes_of(stream) if stream is not None else None
            if data is not None:
                expected, original = bytes.fromhex(stream["expected"]), bytes.fromhex(stream["original"])
                wrong = [i for i, (b, e, o) in enumerate(zip(data, expected, original)) if b not in (e, o)]

                # The byte where a stopped stream ends may hold its first bits, padded with zeros
                prefix = next((i for i, (b, e) in enumerate(zip(data, expected)) if b != e), len(data))
                if wrong == [prefix] and data[prefix] & ~expected[prefix] == 0:
                    wrong = []
                if wrong:
                    problems.append(f"encoder output bytes {wrong[:4]} are neither expected nor original")
            if record is not None:
                if not job["blocks_min"] <= record.blocks <= job["blocks_max"]:
                    problems.append(f"{record.blocks} blocks, allowed {job['blocks_min']}..{job['blocks_max']}")
                if (record.crc_passes, record.calls, record.mem_accesses) != (0, 0, 0):
                    problems.append("an encode record counts CRC passes, calls or memory accesses")
        outcome = "record dropped" if record is None else f"status {record.code}, {record.blocks} blocks"
        self.result(name, not problems, "; ".join(problems) if problems else outcome)

    def variant_job(self, name, job, dump):
        """A job that met a commit: its record and every byte it wrote match one variant."""
        def dumped(addr, count):
            try:
                return bytes(dump[addr + i] for i in range(count))
            except KeyError:
                return None

        record = dumped(job["record_addr"], jm.CPL_BYTES) if job["record_written"] else None
        matched = set()
        misses = []
        for variant in job["variants"]:
            differ = 0 if record is None or record == bytes.fromhex(variant["record"]) else jm.CPL_BYTES
            for region in variant["regions"]:
                expected = bytes.fromhex(region["expected"])
                data = dumped(region["addr"], len(expected))
                if data is None:
                    differ += len(expected)
                else:
                    differ += sum(1 for seen, wanted in zip(data, expected) if seen != wanted)
            if differ == 0:
                matched.add(variant["label"])
            else:
                misses.append(f"{differ} bytes differ from the {variant['label']} profile's outcome")
        self.labels[job["index"]] = matched
        if matched:
            self.result(name, True, f"ran with the {' or '.join(sorted(matched))} profile")
        else:
            code = jm.Record.from_bytes(record).code if record is not None else "none"
            self.result(name, False, f"record status {code}; " + "; ".join(misses))

    # -- decode outcomes block by block -----------------------------------------

    def decode_outcome(self, check):
        """Exact decode jobs: the record, every block status word and payload against the model."""
        seen = []
        for job in check["jobs"]:
            dump = self.observed.dumps.get(job["dump"], {})
            length = len(job["status"])
            block_bytes = job["block_bytes"]

            def read(addr, count):
                data = [dump.get(addr + i) for i in range(count)]
                return None if None in data else bytes(data)

            record = read(job["record_addr"], jm.CPL_BYTES)
            payload = read(job["out_addr"], length * block_bytes)
            status = read(job["status_addr"], 4 * length)
            if None in (record, payload, status):
                self.result(job["name"], False, "its outputs were not recorded")
                seen.append(None)
                continue
            words = [int.from_bytes(status[4 * t:4 * t + 4], "little") for t in range(length)]
            seen.append((payload, words, jm.Record.from_bytes(record)))

            problems = []
            expected_record = jm.Record.from_bytes(bytes.fromhex(job["record"]))
            observed_record = seen[-1][2]
            for field in ("code", "blocks", "crc_passes", "calls", "mem_accesses", "tag", "ring_idx"):
                if getattr(observed_record, field) != getattr(expected_record, field):
                    problems.append(f"record {field} {getattr(observed_record, field)}, "
                                    f"expected {getattr(expected_record, field)}")
            expected_payload = bytes.fromhex(job["payload"])
            blocks = []
            for t in range(length):
                lo, hi = t * block_bytes, (t + 1) * block_bytes
                wrong_bits = sum(bin(a ^ b).count("1") for a, b in zip(payload[lo:hi], expected_payload[lo:hi]))
                if words[t] != job["status"][t] or wrong_bits:
                    blocks.append((t, words[t], job["status"][t], wrong_bits))
            if blocks:
                problems.append(f"{len(blocks)} of {length} blocks differ, first block {blocks[0][0]}")
            self.result(job["name"], not problems, "; ".join(problems) if problems else
                        f"{length} blocks, {observed_record.calls} calls")
            if problems:
                print(f"    stimulus: {job['stimulus']}")
                for t, word, wanted, wrong_bits in blocks:
                    print(f"    block {t}: status {word:#010x} ({describe_status(word)}), expected {wanted:#010x} "
                          f"({describe_status(wanted)}), {wrong_bits} payload bits differ")

        # Jobs that must decode alike, judged on what the design wrote
        for first, second in check.get("same", []):
            name = f"{check['jobs'][second]['name']} decodes as {check['jobs'][first]['name']}"
            if seen[first] is None or seen[second] is None:
                self.result(name, False, "outputs missing")
                continue
            (payload_a, words_a, record_a), (payload_b, words_b, record_b) = seen[first], seen[second]
            differ = [t for t in range(len(words_a)) if words_a[t] != words_b[t]]
            problems = []
            if differ:
                problems.append(f"status words of blocks {differ} differ")
            if payload_a != payload_b:
                problems.append(f"{sum(a != b for a, b in zip(payload_a, payload_b))} payload bytes differ")
            if record_a.calls != record_b.calls or record_a.crc_passes != record_b.crc_passes:
                problems.append(f"calls {record_b.calls} against {record_a.calls}, CRC passes "
                                f"{record_b.crc_passes} against {record_a.crc_passes}")
            self.result(name, not problems, "; ".join(problems))
        if "model" in check:
            self.result("model rule", check["model"]["ok"], check["model"]["detail"])

    # -- stops, held writes and write counts ----------------------------------

    def slot_event(self, event, tag):
        """Details of each slot event of this kind for the job with this tag, in cycle order."""
        return [(cycle, details) for cycle, _, _, kind, seen, details in self.observed.slot_details
                if kind == event and seen == tag]

    def verdict_abort(self, check):
        """Jobs stopped by an abort, against the model's outcome for the calls they made.

        A stop that reaches a slot within a verdict, counted from the end of the sweep's
        last call, lets the verdict complete, and the job makes no further call. The
        windows that ended within the calls made are written and nothing after them.
        Elsewhere the job stops at its next call boundary: after a call in flight, and
        between calls after the next one if the slot had already issued it, as the
        engine takes a call a few cycles after the slot starts it. Where that last call
        ends a sweep, the window's outcome depends on timing the specification leaves
        open, and both block counts are allowed.
        """
        landed = {}
        for job in check["jobs"]:
            name = f"abort of job {job['tag']:#x}"
            expect = next(j for j in self.jobs if j["index"] == job["index"])
            dump = self.observed.dumps.get(f"job{job['index']}", {})
            if any(job["record_addr"] + i not in dump for i in range(jm.CPL_BYTES)):
                self.result(name, False, "its record was not recorded")
                continue
            record = jm.Record.from_bytes(bytes(dump[job["record_addr"] + i] for i in range(jm.CPL_BYTES)))
            stops = self.slot_event("stop", job["tag"])
            if not stops:
                self.result(name, record.code == jm.JOB_OK and not job["timed"],
                            f"no stop reached its slot, record status {record.code}")
                continue
            stop_cycle, (started, ended, last_end) = stops[0]
            offset = stop_cycle - last_end
            verdict_span = job["verdict_cycles"].get(str(ended))
            in_verdict = started == ended and verdict_span is not None and offset <= verdict_span
            if started > ended:
                options = [started]
                where = f"stop during call {started}"
            elif in_verdict:
                options = [ended]
                where = f"stop {offset} cycles into the verdict after call {ended}"
            else:
                options = [ended, ended + 1]
                where = f"stop {offset} cycles after call {ended} ended"
            calls = record.calls if record.calls in options else options[0]
            blocks, passes = jm.stopped_decode(job["block_calls"], job["block_crc_pass"], calls)
            allowed = {blocks}
            if calls > ended and calls in job["sweep_ends"]:
                allowed.add(jm.stopped_decode(job["block_calls"], job["block_crc_pass"], calls - 1)[0])
            length = len(job["block_calls"])

            problems = []
            whole = blocks == length and calls == sum(job["block_calls"])
            if record.code not in ((jm.JOB_ABORTED, jm.JOB_OK) if whole else (jm.JOB_ABORTED,)):
                problems.append(f"record status {record.code}, expected {jm.JOB_ABORTED}")
            if record.calls not in options:
                problems.append(f"{record.calls} calls, expected {' or '.join(map(str, options))}")
            if record.blocks not in allowed:
                problems.append(f"{record.blocks} blocks, expected {' or '.join(map(str, sorted(allowed)))}")
            done = record.blocks if record.blocks in allowed else blocks
            passes = sum(job["block_crc_pass"][:done])
            if record.crc_passes != passes:
                problems.append(f"{record.crc_passes} CRC passes, expected {passes}")
            if record.mem_accesses > job["mem_whole"]:
                problems.append(f"{record.mem_accesses} memory accesses, more than the whole job's {job['mem_whole']}")
            for t in range(length):
                for kind, region in (("payload", expect["payload"][t]), ("status", expect["status"][t])):
                    count = len(region["expected"]) // 2
                    seen = bytes(dump.get(region["addr"] + i, 0x100) & 0xFF for i in range(count))
                    want = region["expected"] if t < done else region["original"]
                    if seen.hex() != want:
                        problems.append(f"block {t} {kind} is not {'written' if t < done else 'untouched'}")

            timed = job["timed"]
            if timed:
                landed.setdefault(timed["kind"], []).append(in_verdict and ended == timed["calls"])
                where = (f"{timed['kind']} verdict after call {timed['calls']}, abort written {timed['delay']} "
                         f"cycles after that call ended: {where}")
            if problems:
                print(f"    stimulus: {job['stimulus']}")
                print(f"    model: windows end after calls {list(accumulate(job['block_calls']))}, "
                      f"verdicts of {job['verdict_cycles'].get(str(ended), 'no')} cycles after call {ended}")
            self.result(name, not problems, "; ".join(problems + [where]) if problems else
                        f"{where}, {record.calls} calls, {record.blocks} blocks")
        for kind, hits in landed.items():
            self.result(f"aborts in a verdict, {kind}", any(hits),
                        f"{sum(hits)} of {len(hits)} stops reached the slot in the verdict")

    def change_abort(self, check):
        """Aborts around the take of a slot's older completion reach only the jobs of the
        aborted queue. The offset is the abort write's script cycle less the cycle in which
        the core's completion port took the older job."""
        offsets = {}
        for entry in check["rounds"]:
            name = f"abort of the {entry['variant']} job {entry['aborted']:#x}, {entry['delay']} cycles"
            problems = []
            takes = [cycle for cycle, _, _, event, tag in self.observed.slots if event == "done" and tag == entry["old"]]
            mark = self.observed.marks.get(entry["mark"])
            if not takes or mark is None:
                self.result(name, False, "the older job's completion or the abort mark was not recorded")
                continue
            offset = mark - takes[0]
            offsets.setdefault(entry["variant"], []).append(offset)
            for tag in entry["kept"]:
                stops = [cycle for cycle, _, _, event, seen in self.observed.slots if event == "stop" and seen == tag]
                if stops:
                    problems.append(f"job {tag:#x} of a queue not aborted saw a stop at cycle {stops[0]} "
                                    f"({stops[0] - takes[0]:+d} from the take)")
            later = [cycle for cycle, _, _, event, tag in self.observed.slots if event == "done" and tag == entry["new"]]
            if not later or later[0] <= takes[0]:
                problems.append("the next job did not complete after the older one")
            stops = [cycle for cycle, _, _, event, seen in self.observed.slots
                     if event == "stop" and seen == entry["aborted"]]
            where = (f"stop reached the slot {stops[0] - takes[0]:+d} from the take" if stops
                     else "no stop reached the slot")
            dump = self.observed.dumps.get(f"job{entry['aborted_index']}", {})
            base = entry["aborted_record"]
            if any(base + i not in dump for i in range(jm.CPL_BYTES)):
                problems.append("the aborted job's record was not recorded")
            else:
                record = jm.Record.from_bytes(bytes(dump[base + i] for i in range(jm.CPL_BYTES)))
                where += f", record status {record.code} with {record.blocks} blocks"
                if entry["must_abort"] and record.code != jm.JOB_ABORTED:
                    problems.append(f"record status {record.code}, expected {jm.JOB_ABORTED}")
                if entry["must_abort"] and not stops:
                    problems.append("the running next job saw no stop")
            detail = f"abort written {offset:+d} from the take, {where}"
            if problems:
                print(f"    stimulus: queue aborted {entry['delay']} cycles after the last call of the older job "
                      f"{entry['old']:#x}, next job {entry['new']:#x} held by the slot")
            self.result(name, not problems, "; ".join(problems + [detail]) if problems else detail)
        low, high = check["span"]
        for variant, seen in sorted(offsets.items()):
            missing = [k for k in range(low, high + 1) if k not in seen]
            self.result(f"aborts of the {variant} job around the take", not missing,
                        f"offsets {min(seen):+d} to {max(seen):+d}" + (f", none at {missing}" if missing else ""))

    def calls_seen(self, check):
        """Calls of each job at the engine, from the per-call record, against the model's count."""
        counts = {}
        for call in self.observed.calls:
            counts[call[5]] = counts.get(call[5], 0) + 1
        for job in check["jobs"]:
            seen = counts.get(job["tag"], 0)
            note = f", {job['note']}" if job["note"] else ""
            self.result(f"{check['label']}, job {job['tag']:#x}", seen == job["calls"],
                        f"{seen} calls compared at the engine, model {job['calls']}{note}")

    def dumped(self, tag, addr, count):
        dump = self.observed.dumps.get(tag, {})
        data = [dump.get(addr + i) for i in range(count)]
        return None if None in data else bytes(data)

    def noiseless(self, check):
        """Noiseless chains against their source payload, not the model: unchanged payloads,
        CRC passes, and one sweep a block with early termination."""
        for job in check["jobs"]:
            name = f"noiseless job {job['tag']:#x} decodes its source"
            source = bytes.fromhex(job["source"])
            payload = self.dumped(f"source{job['tag']:x}", job["out_addr"], len(source))
            status = self.dumped(f"source{job['tag']:x}", job["status_addr"], 4 * job["blocks"])
            if payload is None or status is None:
                self.result(name, False, "its output was not recorded")
                continue
            problems = []
            wrong = sum(bin(a ^ b).count("1") for a, b in zip(payload, source))
            if wrong:
                problems.append(f"{wrong} payload bits differ from the source")
            for t in range(job["blocks"]):
                fields = jm.pkg.status_fields(int.from_bytes(status[4 * t:4 * t + 4], "little"))
                if job["crc"] and fields["crc"] != 1:
                    problems.append(f"block {t} CRC result {fields['crc']}")
                if fields["sweeps"] != job["sweeps"]:
                    problems.append(f"block {t} ran {fields['sweeps']} sweeps, expected {job['sweeps']}")
            self.result(name, not problems, "; ".join(problems) if problems else
                        f"{job['blocks']} blocks, {job['sweeps']} sweep{'' if job['sweeps'] == 1 else 's'} each")

    def perm_once(self, check):
        """A payload with a single 1 gives exactly J ones in the parity of each component."""
        t_len, n_par, j = check["t_len"], check["n_par"], check["j"]
        offsets = check["offsets"]
        failures = []
        for job in check["jobs"]:
            data = self.dumped(f"stream{job['tag']:x}", job["out_addr"], job["out_len"])
            if data is None:
                failures.append(f"position {job['position']}: stream not recorded")
                continue
            bits = np.unpackbits(np.frombuffer(data, np.uint8), bitorder="little")
            weights = [0, 0, 0]
            for t in range(len(offsets) - 1):
                start = offsets[t]
                systematic = t_len if t == 0 else 0
                weights[0] += int(bits[start:start + systematic].sum())
                for component in (0, 1):
                    lo = start + systematic + component * n_par
                    weights[1 + component] += int(bits[lo:lo + n_par].sum())
            if weights != [1, j, j]:
                failures.append(f"position {job['position']}: systematic, upper and lower weights {weights}")
        self.result("each information bit once per component", not failures,
                    "; ".join(failures[:4]) if failures else
                    f"{len(check['jobs'])} positions, each with weights 1, {j} and {j}")

    def stop_in_window(self, check):
        """A stop that reached a job while its window held target blocks not yet finished."""
        for job in check["jobs"]:
            name = f"stop of job {job['tag']:#x} inside a window"
            stops = self.slot_event("stop", job["tag"])
            if not stops:
                self.result(name, False, "no stop reached its slot")
                continue
            started, ended, _ = stops[0][1]
            ends = list(accumulate(job["block_calls"]))
            target = next((t for t, end in enumerate(ends) if end > ended), None)
            if target is None:
                self.result(name, False, f"the stop came after the last window, call {ended}")
                continue
            into = ended - (ends[target - 1] if target else 0)
            self.result(name, into > 0 or started > ended,
                        f"stop after {ended} calls ended and {started} started, {into} calls into the window of "
                        f"target {target} of {len(ends)}")

    def error_response(self, job):
        """Cycle of the first error response to a transfer that touched the job's error range."""
        if job["kind"] == "read":
            hits = [cycle for _, cycle, _, addr, beats, resp in self.observed.of("R")
                    if resp != 0 and overlaps(addr, beats, job["lo"], job["hi"] - job["lo"])]
        else:
            hits = [cycle for cycle, resp, lo, hi in self.observed.strobed
                    if resp != 0 and lo < job["hi"] and job["lo"] < hi]
        return min(hits) if hits else None

    def slot_of(self, tag):
        """(core, slot, start, done) of the job with this tag, from the slot events."""
        starts = [(cycle, core, slot) for cycle, core, slot, event, seen in self.observed.slots
                  if event == "start" and seen == tag]
        dones = [cycle for cycle, _, _, event, seen in self.observed.slots if event == "done" and seen == tag]
        if not starts or not dones:
            return None
        return starts[0][1], starts[0][2], starts[0][0], dones[0]

    def bus_error_stop(self, check):
        """A job stopped by a bus error while its window runs in the middle of its chain.

        The error response on the bus must touch the job's error range, and the error
        must reach its core after the job has ended the calls of its first decoded
        windows and before its last call. The job beside it must hold the other slot of
        the core at that time, and with more than one core another core must run a job.
        The job stops at its next call boundary: besides the calls the engine had started
        when the error reached the core, the slot may start one more, as it issues a call
        before the engine takes it. Its record says BUS_ERROR and counts the blocks
        written before the error, and no write of the job reaches a block after them.
        """
        for job in check["jobs"]:
            name = f"bus-error stop of job {job['tag']:#x}"
            problems = []
            response = self.error_response(job)
            seen = self.slot_event(f"{job['kind']}_error", job["tag"])
            where = self.slot_of(job["tag"])
            if response is None or not seen or where is None:
                self.result(name, False, "no error response on the bus, no error at the job's core or no slot "
                            "events of the job were recorded")
                continue
            core, slot, start, done = where
            error, (started, ended, _) = seen[0]
            ends = list(accumulate(job["block_calls"]))
            target = next((t for t, end in enumerate(ends) if end > ended), len(ends))
            into = ended - (ends[target - 1] if target else 0)
            where_text = (f"error response at cycle {response}, at the core at {error} on core {core} slot {slot}, "
                          f"{ended} calls ended, {into} into the window of target {target} of {job['length']}")
            if not start < error < done:
                problems.append(f"the error reached the core outside the job, from cycle {start} to {done}")
            if not ends[job["decoded"] - 1] <= ended < ends[-1]:
                problems.append(f"the error did not reach the core after the first {job['decoded']} windows "
                                "and before the last call")

            # The other slot of the core, and with more cores another core, hold jobs of their own
            other = self.slot_of(job["beside"])
            if other is None or other[:2] != (core, 1 - slot) or not other[2] < error < other[3]:
                problems.append(f"job {job['beside']:#x} did not hold the other slot when the error arrived")
            else:
                where_text += f", job {job['beside']:#x} on the other slot"
            running = [f"{tag:#x} on core {found[0]}" for tag in job["others"]
                       for found in [self.slot_of(tag)] if found and found[0] != core and found[2] < error < found[3]]
            if running:
                where_text += f", {' and '.join(running)}"
            elif job["cores"] > 1:
                problems.append("no job ran on another core when the error arrived")

            # The record
            dump = self.observed.dumps.get(f"job{job['index']}", {})
            if any(job["record_addr"] + i not in dump for i in range(jm.CPL_BYTES)):
                self.result(name, False, "its record was not recorded")
                continue
            record = jm.Record.from_bytes(bytes(dump[job["record_addr"] + i] for i in range(jm.CPL_BYTES)))
            if record.code != jm.JOB_BUS_ERROR:
                problems.append(f"record status {record.code}, expected {jm.JOB_BUS_ERROR}")
            if not started <= record.calls <= started + 1:
                problems.append(f"{record.calls} calls, expected {started} or {started + 1}")
            if job["blocks"] is not None:
                allowed = {job["blocks"]}
            else:
                allowed = {jm.stopped_decode(job["block_calls"], job["block_crc_pass"], record.calls)[0]}
                if record.calls in ends:
                    allowed.add(jm.stopped_decode(job["block_calls"], job["block_crc_pass"], record.calls - 1)[0])
            if record.blocks not in allowed:
                problems.append(f"{record.blocks} blocks, expected {' or '.join(map(str, sorted(allowed)))}")
            if record.blocks < job["decoded"]:
                problems.append(f"{record.blocks} blocks, fewer than the {job['decoded']} decoded before the error")
            passes = sum(job["block_crc_pass"][:record.blocks])
            if record.crc_passes != passes:
                problems.append(f"{record.crc_passes} CRC passes, expected {passes}")
            if record.mem_accesses > job["mem_whole"]:
                problems.append(f"{record.mem_accesses} memory accesses, more than the whole job's "
                                f"{job['mem_whole']}")

            # No write of a block after the ones counted and the one that may be cut short
            after = record.blocks + 1
            for label, base, size in (("payload", job["out_addr"], job["block_bytes"]),
                                      ("status", job["status_addr"], 4)):
                lo, hi = base + after * size, base + job["length"] * size
                stray = [cycle for cycle, _, first, end in self.observed.strobed if first < hi and lo < end]
                if stray:
                    problems.append(f"{label} of a block after block {record.blocks} written at cycle {stray[0]}")
            self.result(name, not problems, "; ".join(problems + [where_text]) if problems else
                        f"{where_text}; {record.calls} calls ({started} started when the error arrived), "
                        f"{record.blocks} blocks, {record.crc_passes} CRC passes")

    def window_hold(self, check):
        """Output writes of a block held past the start of the next window."""
        for job in check["jobs"]:
            windows = dict((details[0], cycle) for cycle, details in self.slot_event("window", job["tag"]))
            held = 0
            for t in range(job["blocks"] - 1):
                start = windows.get(t + 1)
                ends = [cycle for cycle, _, _ in self.written(job["out_addr"] + t * job["block_bytes"],
                                                              job["block_bytes"])]
                if start is not None and ends and max(ends) > start:
                    held += 1
            self.result(f"write ready held at window starts, job {job['tag']:#x}",
                        len(windows) == job["blocks"] and held > 0,
                        f"{len(windows)} window starts seen for {job['blocks']} blocks, {held} blocks written after "
                        f"the next window started")

    def writes_once(self, check):
        """Every byte of a decode job's output and status buffers written once, by bursts that answered OKAY."""
        for job in check["jobs"]:
            problems = []
            for label, base, count in (("output", job["out_addr"], job["out_bytes"]),
                                       ("status", job["status_addr"], job["status_bytes"])):
                spans = sorted((first, end) for _, first, end in self.written(base, count + jm.CPL_BYTES))
                covered = 0
                for (first, end), following in zip(spans, spans[1:] + [(None, None)]):
                    covered += end - first
                    if following[0] is not None and following[0] < end:
                        problems.append(f"{label} bytes from {following[0]:#x} written twice")
                        break
                if covered != count or (spans and (spans[0][0] != base or spans[-1][1] != base + count)):
                    problems.append(f"{covered} of {count} {label} bytes written")
            self.result(f"writes of job {job['tag']:#x} once each", not problems, "; ".join(problems))

    # -- ordering and timing ---------------------------------------------------

    def commit_race(self, check):
        """Jobs of one queue start in ring order, so the profiles they took follow the commits."""
        order = check["labels"]
        counts = {label: 0 for label in order}
        problems = []
        for queue in sorted({job["queue"] for job in self.jobs if job["variants"]}):
            epoch = 0
            seen = []
            for job in sorted((j for j in self.jobs if j["variants"] and j["queue"] == queue),
                              key=lambda j: j["index"]):
                labels = self.labels.get(job["index"], set())
                if not labels:
                    problems.append(f"queue {queue} entry {job['ring_idx']} matches no profile")
                    break
                while epoch < len(order) and order[epoch] not in labels:
                    epoch += 1
                if epoch == len(order):
                    problems.append(f"queue {queue} took profiles {' '.join(seen + [min(labels)])} in ring order")
                    break
                seen.append(order[epoch])
                if len(labels) == 1:
                    counts[order[epoch]] += 1
        if not problems and min(counts.values()) == 0:
            problems.append("the commit met no dispatch, so one profile was never taken")
        tally = ", ".join(f"{count} {label}" for label, count in counts.items())
        self.result("profile commit racing dispatch", not problems, "; ".join(problems + [tally]))


    def written(self, base, count):
        """(cycle, first, end) of each successful write burst that wrote bytes of [base, base+count)."""
        return [(cycle, max(lo, base), min(hi, base + count)) for cycle, resp, lo, hi in self.observed.strobed
                if resp == 0 and lo < base + count and base < hi]

    def record_slots(self, base, entries):
        """Ring slots written, in write-response order, with the response cycle."""
        slots = []
        for cycle, first, end in self.written(base, entries * jm.CPL_BYTES):
            for slot_addr in range(first - (first - base) % jm.CPL_BYTES, end, jm.CPL_BYTES):
                slots.append(((slot_addr - base) // jm.CPL_BYTES, cycle))
        return slots

    def overlap(self, check):
        """Each listed job was dispatched to a slot before the slot's last job completed, and
        the jobs that met a commit took the profile their start order gives them."""
        histories = {}
        for cycle, core, slot, event, tag in self.observed.slots:
            histories.setdefault((core, slot), []).append((cycle, event, tag))
        missing = []
        for tag in check["tags"]:
            joined = False
            for history in histories.values():
                starts = [cycle for cycle, event, other in history if event == "start" and other == tag]
                if not starts:
                    continue
                earlier = [(cycle, other) for cycle, event, other in history if event == "start" and cycle < starts[0]]
                reset = self.observed.marks.get(check.get("reset_mark"))
                if earlier:
                    previous = max(earlier)[1]
                    dones = [cycle for cycle, event, other in history if event == "done" and other == previous]
                    if dones:
                        joined = dones[0] > starts[0]
                    else:
                        joined = reset is not None and reset > starts[0]
            if not joined:
                missing.append(f"{tag:#x}")
        self.result(check["label"], not missing,
                    f"{len(check['tags'])} jobs" if not missing else f"no overlap for {', '.join(missing)}")
        for entry in check.get("profiles", []):
            labels = self.labels.get(entry["index"], set())
            self.result(f"profile of job{entry['index']}", labels == {entry["label"]},
                        f"matched {sorted(labels)}, expected {entry['label']}")

    @staticmethod
    def shown_cycles(slots):
        """Cycle by which the head can show each position of a ring that has not wrapped: the
        latest response among that position and every one below it."""
        first = {}
        for slot, cycle in slots:
            first.setdefault(slot, cycle)
        shown = []
        latest = None
        for position in range(len(first)):
            if position not in first:
                break
            latest = first[position] if latest is None else max(latest, first[position])
            shown.append(latest)
        return shown

    def record_order(self, check):
        """Records may land in any order, but each goes to its own position once, and the
        positions written are exactly the next ones of the ring."""
        slots = [slot for slot, _ in self.record_slots(check["base"], check["entries"])]
        expected = [i % check["entries"] for i in range(len(slots))]
        ok = sorted(slots) == sorted(expected)
        self.result(f"record order, queue {check['queue']}", ok,
                    f"{len(slots)} records at their positions" if ok else f"slots {slots}")

    def irq_count(self, check):
        slots = self.record_slots(check["base"], check["entries"])
        rises = self.observed.irq_rises(check["queue"])
        name = f"interrupt by count, queue {check['queue']}"
        if len(slots) < check["count"] or not rises:
            self.result(name, False, f"{len(slots)} records and {len(rises)} rises")
            return
        shown = self.shown_cycles(slots)
        if len(shown) < check["count"]:
            self.result(name, False, f"positions 0 to {check['count'] - 1} not all written")
            return
        cause = shown[check["count"] - 1]
        delay = rises[0] - cause
        self.result(name, 0 <= delay <= IRQ_SLACK, f"rose {delay} cycles after record {check['count']}")

    def irq_timeout(self, check):
        slots = self.record_slots(check["base"], check["entries"])
        rises = self.observed.irq_rises(check["queue"])
        name = f"interrupt by timeout, queue {check['queue']}"
        if not slots or not rises:
            self.result(name, False, f"{len(slots)} records and {len(rises)} rises")
            return
        shown = self.shown_cycles(slots)
        if not shown:
            self.result(name, False, "position 0 not written")
            return
        delay = rises[0] - shown[0]
        ok = check["timeout"] <= delay <= check["timeout"] + IRQ_SLACK
        self.result(name, ok, f"rose {delay} cycles after the first record, timeout {check['timeout']}")

    def first_read(self, addr, count):
        cycles = [cycle for _, cycle, _, a, beats, _ in self.observed.of("AR") if overlaps(a, beats, addr, count)]
        return min(cycles) if cycles else None

    @staticmethod
    def ring_slots(addr, beats, base, count, size):
        """Entries of size bytes of the ring [base, base+count) that a burst touches."""
        lo, hi = max(addr, base), min(addr + 32 * beats, base + count)
        return 0 if lo >= hi else (hi - 1 - base) // size - (lo - base) // size + 1

    def entries_held(self, check):
        """Completion entries of each queue, counted from its descriptor reads to its record
        write responses: no queue above its share, and the reserve of every queue free."""
        changes = []
        for kind, cycle, ident, addr, beats, _ in self.observed.events:
            for ring in check["queues"]:
                if kind == "AR" and ident == check["read_id"]:
                    count = self.ring_slots(addr, beats, ring["desc_base"], ring["desc_bytes"], jm.DESC_BYTES)
                    if count:
                        changes.append((cycle, 1, ring["queue"], count))
                elif kind == "B" and ident == check["write_id"]:
                    count = self.ring_slots(addr, beats, ring["cpl_base"], ring["cpl_bytes"], jm.CPL_BYTES)
                    if count:
                        changes.append((cycle, 0, ring["queue"], -count))

        # Frees go first within a cycle, so the counts are never above what the block holds
        held = [0] * jm.NUM_QUEUES
        peak = [0] * jm.NUM_QUEUES
        short = None
        for cycle, _, q, count in sorted(changes):
            held[q] += count
            peak[q] = max(peak[q], held[q])
            claimed = sum(max(entries, check["reserve"]) for entries in held)
            if short is None and claimed > check["entries"]:
                short = (cycle, list(held))
        self.result("completion entries within each queue's share", max(peak) <= check["cap"],
                    f"peaks {peak}, share {check['cap']}")
        detail = (f"held {short[1]} at cycle {short[0]}, more than {check['entries']} entries with "
                  f"{check['reserve']} kept for each queue" if short else f"{check['reserve']} kept for each queue")
        self.result("completion entries kept for every queue", short is None, detail)

    def fetch_bound(self, check):
        """The queue's first descriptor read comes within the bound after its doorbell."""
        name = f"descriptor fetch of queue {check['queue']}"
        mark = self.observed.marks.get(check["mark"])
        if mark is None:
            self.result(name, False, f"no mark {check['mark']!r}")
            return
        reads = [cycle for _, cycle, ident, addr, beats, _ in self.observed.of("AR")
                 if ident == check["read_id"] and cycle >= mark and overlaps(addr, beats, check["lo"], check["bytes"])]
        if not reads:
            self.result(name, False, "no descriptor read after the doorbell")
            return
        delay = min(reads) - mark
        self.result(name, delay <= check["bound"],
                    f"first read {delay} cycles after the doorbell, bound {check['bound']}")

    def first_input(self, check):
        """Report when the job's input is first read after its doorbell."""
        mark = self.observed.marks.get(check["mark"])
        cycle = self.first_read(check["addr"], check["bytes"])
        delay = "no read" if mark is None or cycle is None else f"{cycle - mark} cycles"
        print(f"queue {check['queue']}: job input first read after the doorbell: {delay}")

    def priority(self, check):
        started = []
        for job in check["jobs"]:
            cycle = self.first_read(job["addr"], job["bytes"])
            if cycle is None:
                self.result("encoder dispatch by priority", False, f"no read of the input at {job['addr']:#x}")
                return
            started.append((cycle, job["queue"], job["high"], job["addr"]))
        started.sort()
        order = [queue for _, queue, _, _ in started]
        classes = [high for _, _, high, _ in started]
        by_class = classes == sorted(classes, reverse=True)
        in_ring = all([a for _, q, _, a in started if q == queue] ==
                      [job["addr"] for job in check["jobs"] if job["queue"] == queue] for queue in set(order))
        self.result("encoder dispatch by priority", by_class and in_ring, f"queue order {order}")

    def not_blocked(self, check):
        start = self.first_read(check["decode"]["addr"], check["decode"]["bytes"])
        writes = [cycle for _, cycle, _, a, beats, _ in self.observed.of("AW")
                  for region in check["encoder"] if overlaps(a, beats, region["addr"], region["bytes"])]
        ok = start is not None and writes and start < max(writes)
        self.result("decode not blocked by a waiting encode", bool(ok),
                    f"decode input read at {start}, last high-class encoder write at {max(writes) if writes else None}")

    def throughput(self, check):
        per_job = []
        for job in check["status"]:
            cycles = []
            for cycle, first, end in self.written(job["addr"], 4 * job["blocks"]):
                cycles += [cycle] * (-(-(end - first) // 4))
            per_job.append(sorted(cycles))
        if any(len(cycles) != job["blocks"] for cycles, job in zip(per_job, check["status"])):
            self.result("throughput", False, "not every block status write was seen")
            return
        start = self.observed.marks.get("start")
        if start is None:
            self.result("throughput", False, "the start mark was not recorded")
            return
        clock_ghz = check["clock_mhz"] / 1e3

        # Each job holds one slot. Every slot is busy from the last job's first block to the
        # first job's last block, and each slot's rate is taken between its own blocks there.
        steady_from = max(cycles[0] for cycles in per_job)
        steady_to = min(cycles[-1] for cycles in per_job)
        slot_rates = []
        steady_blocks = 0
        for cycles in per_job:
            inside = [cycle for cycle in cycles if steady_from <= cycle <= steady_to]
            if len(inside) < 2 or inside[-1] == inside[0]:
                self.result("throughput", False, f"a slot wrote {len(inside)} blocks while all "
                            f"{len(per_job)} slots were busy, too few for a rate")
                return
            slot_rates.append((len(inside) - 1) / (inside[-1] - inside[0]))
            steady_blocks += len(inside)
        blocks_per_cycle = sum(slot_rates)
        steady_t = blocks_per_cycle * check["t_len"] * clock_ghz
        steady_payload = blocks_per_cycle * check["payload_bits"] * clock_ghz

        total = sum(len(cycles) for cycles in per_job)
        span = max(cycles[-1] for cycles in per_job) - start
        whole_t = total * check["t_len"] / span * clock_ghz
        whole_payload = total * check["payload_bits"] / span * clock_ghz
        print(f"throughput: steady state, all {len(per_job)} slots busy from cycle {steady_from} to {steady_to}: "
              f"{steady_blocks} blocks, {1 / blocks_per_cycle * len(per_job):.0f} cycles per block per slot")
        print(f"throughput: steady state {steady_t:.3f} Gb/s of T bits, {steady_payload:.3f} Gb/s of payload bits "
              f"at {check['clock_mhz']:.0f} MHz (criterion)")
        print(f"throughput: whole run, first doorbell to last status write with fill and drain, {total} blocks in "
              f"{span} cycles: {whole_t:.3f} Gb/s of T bits, {whole_payload:.3f} Gb/s of payload bits (not judged)")
        if check["target_gbps"] is None:
            self.result("throughput", True, f"steady state {steady_t:.3f} Gb/s of T bits, reported without a target")
            return
        self.result("throughput", steady_t >= check["target_gbps"],
                    f"steady state {steady_t:.3f} Gb/s of T bits against the {check['target_gbps']} Gb/s target")

    def turnover(self, check):
        """Rate over the span in which every slot is busy or changing jobs, with jobs queued."""
        per_job = []
        for job in check["status"]:
            cycles = []
            for cycle, first, end in self.written(job["addr"], 4 * job["blocks"]):
                cycles += [cycle] * (-(-(end - first) // 4))
            per_job.append(sorted(cycles))
        label = check["label"]
        if any(len(cycles) != job["blocks"] for cycles, job in zip(per_job, check["status"])):
            self.result(label, False, "not every block status write was seen")
            return
        start = self.observed.marks.get("start")
        if start is None:
            self.result(label, False, "the start mark was not recorded")
            return
        slots = check["slots"]
        if len(per_job) < check["jobs_per_slot"] * slots:
            self.result(label, False, f"{len(per_job)} jobs for {slots} slots, fewer than "
                        f"{check['jobs_per_slot']} a slot")
            return
        clock_ghz = check["clock_mhz"] / 1e3

        # From the first block of the last job of the first wave to the first block of the
        # last job: every slot holds a job or is between two, and jobs wait in the rings
        firsts = sorted(cycles[0] for cycles in per_job)
        lasts = [cycles[-1] for cycles in per_job]
        interval_from, interval_to = firsts[slots - 1], firsts[-1]
        ends_inside = sum(1 for cycle in lasts if interval_from < cycle < interval_to)
        starts_inside = sum(1 for cycle in firsts if interval_from < cycle < interval_to)
        blocks = sum(1 for cycles in per_job for cycle in cycles if interval_from < cycle <= interval_to)
        span = interval_to - interval_from
        if span <= 0 or ends_inside < slots:
            self.result(label, False, f"only {ends_inside} job ends fall inside the interval, fewer than "
                        f"the {slots} slots")
            return
        rate_t = blocks * check["t_len"] / span * clock_ghz
        rate_payload = blocks * check["payload_bits"] / span * clock_ghz
        total = sum(len(cycles) for cycles in per_job)
        whole = max(lasts) - start
        whole_t = total * check["t_len"] / whole * clock_ghz
        whole_payload = total * check["payload_bits"] / whole * clock_ghz
        print(f"{label}: interval from cycle {interval_from} to {interval_to}, {ends_inside} job ends and "
              f"{starts_inside} job starts inside, {blocks} blocks, {span / blocks * slots:.0f} cycles per block "
              f"per slot")
        print(f"{label}: interval {rate_t:.3f} Gb/s of T bits, {rate_payload:.3f} Gb/s of payload bits at "
              f"{check['clock_mhz']:.0f} MHz")
        print(f"{label}: whole run, first doorbell to last status write, {total} blocks in {whole} cycles: "
              f"{whole_t:.3f} Gb/s of T bits, {whole_payload:.3f} Gb/s of payload bits")
        self.turnover_costs(label, check)
        self.job_change_steps(label, check)
        if check.get("dispatch_loss"):
            self.dispatch_loss(label, (interval_from, interval_to), (start, max(lasts)), span * slots / blocks)
        if check.get("target_gbps") is None:
            self.result(label, True, f"interval {rate_t:.3f} Gb/s of T bits, reported without a target")
        else:
            self.result(label, rate_t >= check["target_gbps"],
                        f"interval {rate_t:.3f} Gb/s of T bits against the {check['target_gbps']} Gb/s target")

    def turnover_costs(self, label, check):
        """Where a slot's cycles go around a job change, from its core's dispatch and completion
        ports, the engine's first call and the job's first and last block status writes. Jobs
        are paired in the order of their dispatches to the slot, and a next job may be
        dispatched before the old one completes."""
        blocks = {}
        for job in check["status"]:
            cycles = sorted(cycle for cycle, first, end in self.written(job["addr"], 4 * job["blocks"]))
            blocks[job["tag"]] = (cycles[0], cycles[-1]) if cycles else None
        events = {}
        for cycle, core, slot, event, tag in self.observed.slots:
            events.setdefault((core, slot), []).append((cycle, event, tag))
        if not events:
            print(f"{label}: no slot events were recorded")
            return
        idle, to_call, to_block, after_block, block_gap = [], [], [], [], []
        for history in events.values():
            starts = {tag: cycle for cycle, event, tag in history if event == "start"}
            calls = {tag: cycle for cycle, event, tag in history if event == "call"}
            dones = {tag: cycle for cycle, event, tag in history if event == "done"}
            order = [tag for _, tag in sorted((cycle, tag) for tag, cycle in starts.items())]
            for tag in order:
                if tag in calls:
                    to_call.append(calls[tag] - starts[tag])
                if blocks.get(tag):
                    to_block.append(blocks[tag][0] - starts[tag])
                    if tag in dones:
                        after_block.append(dones[tag] - blocks[tag][1])
            for old, new in zip(order, order[1:]):
                if old in dones:
                    idle.append(max(0, starts[new] - dones[old]))
                if blocks.get(old) and blocks.get(new):
                    block_gap.append(blocks[new][0] - blocks[old][1])

        def mean(values):
            return f"{sum(values) / len(values):.0f}" if values else "none"

        print(f"{label}: per job change, mean cycles: slot idle between completion and next dispatch "
              f"{mean(idle)} ({len(idle)} changes), dispatch to first engine call {mean(to_call)}, dispatch "
              f"to first block status {mean(to_block)}, last block status to completion {mean(after_block)}, "
              f"last block of one job to first block of the next {mean(block_gap)}")

    def dispatch_loss(self, label, interval, run, block_cycles):
        """Slot-cycles lost to the choice of slot at dispatch. A job is ready from its first
        transmission in the stores, and it waits bound while its slot's older job still has its
        window. A slot is free while it holds no job at all. In each cycle, as many free slots
        as there are ready jobs bound behind a running window could have run one of them, had
        dispatch chosen the slot that freed first. The figure is an upper bound, because such a
        slot may not yet have been able to take a job when the waiting job was dispatched."""
        histories = {}
        for cycle, core, slot, event, tag in self.observed.slots:
            histories.setdefault((core, slot), {}).setdefault(tag, {}).setdefault(event, cycle)
        begin, end = run
        free = np.zeros(end - begin, np.int32)
        waiting = np.zeros(end - begin, np.int32)
        bound, waits, unready = 0, [], 0

        def span(lo, hi):
            return slice(min(max(lo, begin), end) - begin, min(max(hi, begin), end) - begin)

        for times in histories.values():
            jobs = sorted((marks["start"], marks) for marks in times.values() if "start" in marks)
            held = np.zeros(end - begin, bool)
            for _, marks in jobs:
                held[span(marks["start"], marks.get("window_end", end))] = True
            free += ~held
            for (_, old), (_, new) in zip(jobs, jobs[1:]):
                old_end = old.get("window_end", end)
                if new["start"] >= old_end:
                    continue
                bound += 1
                if "loaded" not in new:
                    unready += 1
                    continue
                if new["loaded"] < old_end:
                    waiting[span(new["loaded"], old_end)] += 1
                    waits.append(old_end - new["loaded"])
        if not histories:
            print(f"{label}: no slot events were recorded, so the dispatch loss is not measured")
            return
        lost = np.minimum(free, waiting)
        idle = np.maximum(free - waiting, 0)
        inside = span(*interval)
        slot_cycles = (interval[1] - interval[0]) * len(histories)
        mean_wait = sum(waits) / len(waits) if waits else 0
        print(f"{label}: {bound} jobs dispatched to a slot whose older job still had its window, {len(waits)} "
              f"of them waiting ready behind it for {mean_wait:.0f} cycles on average "
              f"({mean_wait / block_cycles:.2f} blocks of a slot), at most {max(waits, default=0)}"
              + (f"; {unready} with no first transmission recorded" if unready else ""))
        print(f"{label}: dispatch loss in the interval: {int(lost[inside].sum())} slot-cycles in which a slot "
              f"held no job while a ready job waited behind another slot's window, "
              f"{lost[inside].sum() / slot_cycles:.2%} of the interval's {slot_cycles} slot-cycles; "
              f"{int(idle[inside].sum())} more slot-cycles with no job and none waiting "
              f"({idle[inside].sum() / slot_cycles:.2%})")
        print(f"{label}: dispatch loss over the whole run: {int(lost.sum())} slot-cycles, "
              f"{lost.sum() / ((end - begin) * len(histories)):.2%} of {(end - begin) * len(histories)}; "
              f"{int(idle.sum())} more slot-cycles with no job and none waiting")

    # -- early termination at speed -----------------------------------------------

    def et_throughput(self, check):
        """Rates, calls per block, the engine's busy cycles and its idle cycles around verdicts."""
        label = check["label"]
        per_job = {}
        for job in check["status"]:
            cycles = []
            for cycle, first, end in self.written(job["addr"], 4 * job["blocks"]):
                cycles += [cycle] * (-(-(end - first) // 4))
            per_job[job["tag"]] = sorted(cycles)
        if any(len(per_job[job["tag"]]) != job["blocks"] for job in check["status"]):
            self.result(label, False, "not every block status write was seen")
            return
        start = self.observed.marks.get("start")
        if start is None:
            self.result(label, False, "the start mark was not recorded")
            return
        slots = check["slots"]
        clock_ghz = check["clock_mhz"] / 1e3

        # Take the span in which every slot holds a job, or with job changes the turnover interval
        firsts = sorted(cycles[0] for cycles in per_job.values())
        lasts = [cycles[-1] for cycles in per_job.values()]
        if check["jobs_per_slot"] > 1:
            interval_from, interval_to = firsts[slots - 1], firsts[-1]
            bounds = "from the last first-wave job's first block to the last job's first block"
        else:
            interval_from, interval_to = max(firsts), min(lasts)
            bounds = "all slots busy, from the last job's first block to the first job's last block"
        span = interval_to - interval_from
        blocks = sum(1 for cycles in per_job.values() for cycle in cycles if interval_from < cycle <= interval_to)
        if span <= 0 or blocks == 0:
            self.result(label, False, f"no interval in which every slot is busy ({interval_from} to {interval_to})")
            return
        rate_t = blocks * check["t_len"] / span * clock_ghz
        rate_payload = blocks * check["payload_bits"] / span * clock_ghz
        total = sum(len(cycles) for cycles in per_job.values())
        run_end = max(lasts)
        whole = run_end - start
        whole_t = total * check["t_len"] / whole * clock_ghz
        whole_payload = total * check["payload_bits"] / whole * clock_ghz
        print(f"{label}: interval {bounds}, cycles {interval_from} to {interval_to}, {blocks} blocks, "
              f"{span / blocks * slots:.0f} cycles per block per slot")
        print(f"{label}: interval {rate_t:.3f} Gb/s of T bits, {rate_payload:.3f} Gb/s of payload bits at "
              f"{check['clock_mhz']:.0f} MHz")
        print(f"{label}: whole run, first doorbell to last status write, {total} blocks in {whole} cycles: "
              f"{whole_t:.3f} Gb/s of T bits, {whole_payload:.3f} Gb/s of payload bits")
        problems = []

        # Calls per block from the status words the design wrote
        seen_calls, model_calls = 0, sum(check["calls"].values())
        for job in check["status"]:
            dump = self.observed.dumps.get(f"decode{job['tag']:x}", {})
            for t in range(job["blocks"]):
                data = [dump.get(job["addr"] + 4 * t + i) for i in range(4)]
                if None in data:
                    problems.append(f"status words of job {job['tag']:#x} were not recorded")
                    break
                seen_calls += jm.pkg.status_fields(int.from_bytes(bytes(data), "little"))["calls"]
        if seen_calls != model_calls:
            problems.append(f"{seen_calls} calls in the status words, model {model_calls}")
        full = check["calls_full"]
        print(f"{label}: {seen_calls} calls for {total} blocks, {seen_calls / total:.2f} a block against the "
              f"model's {model_calls / total:.2f} on the same chains ({seen_calls / total / full:.1%} of {full}); "
              f"the study gives {check['study_calls']} over {check['study_blocks']:,} blocks, and this "
              f"sample of {total} blocks is smaller")

        # Each call holds the engine from its first output beat to its last, plus the tail steps
        tail = check["stream_cycles"] - check["groups"]
        calls = {}
        for accept, first, last, core, slot, tag, index, component, beats in self.observed.calls:
            if (tag, index) in calls:
                problems.append(f"call {index} of job {tag:#x} was recorded twice")
            calls[(tag, index)] = (core, slot, first, last + tail, beats)
        for key, count in check["calls"].items():
            tag = int(key, 16)
            missing = [index for index in range(count) if (tag, index) not in calls]
            if missing:
                problems.append(f"{len(missing)} of the {count} calls of job {tag:#x} were not recorded")
        short = sum(1 for call in calls.values() if call[4] != check["groups"])
        if short:
            problems.append(f"{short} calls have other than {check['groups']} output beats")
        if not calls or problems:
            self.result(label, False, "; ".join(problems) or "no engine call was recorded")
            return
        stalled = sum(1 for call in calls.values() if call[3] - tail - call[2] + 1 != check["groups"])
        cores = sorted({call[0] for call in calls.values()})
        base = start
        size = max(call[3] for call in calls.values()) - base + 2
        busy = {core: np.zeros(size, bool) for core in cores}
        for core, _, first, end, _ in calls.values():
            busy[core][first - base:end - base + 1] = True
        spans = (("interval", interval_from, interval_to), ("whole run", start, run_end))
        for name, lo, hi in spans:
            shares = [busy[core][lo - base:hi - base].mean() for core in cores]
            print(f"{label}: {name}: engine busy {sum(shares) / len(shares):.1%} of the cycles over {len(cores)} "
                  f"cores ({min(shares):.1%} to {max(shares):.1%} a core)")
        print(f"{label}: a call holds its engine for {check['groups']} output beats and {tail} tail cycles; "
              f"{stalled} of {len(calls)} calls had gaps between their beats")

        # Input reads: rate over the interval and in each 2,000-cycle span of it
        beats = np.zeros(size, np.int64)
        loads = {}
        for kind, cycle, _, addr, length, _ in self.observed.of("R"):
            for job in check["status"]:
                if job["in_addr"] <= addr < job["in_addr"] + job["in_len"] and start <= cycle < start + size:
                    beats[cycle - base] += length
                    loads.setdefault(job["tag"], []).append(cycle)
        in_flight = sum((1 if kind == "AR" else -1) * (interval_to - max(cycle, interval_from))
                        for kind, cycle, *_ in self.observed.of("AR") + self.observed.of("R") if cycle < interval_to)
        bins = [beats[lo - base:lo - base + 2000].sum() / 2000 * 32
                for lo in range(interval_from, interval_to - 2000 + 1, 2000)]
        rate = beats[interval_from - base:interval_to - base].sum() / span * 32
        block_bytes = check["status"][0]["in_len"] / check["status"][0]["blocks"]
        ceiling = rate / block_bytes * check["t_len"] * clock_ghz
        print(f"{label}: interval: input read at {rate:.2f} bytes a cycle"
              + (f" ({min(bins):.2f} to {max(bins):.2f} in each 2,000-cycle span)" if bins else "")
              + f", {in_flight / span:.1f} read bursts in flight on average; at {block_bytes:.1f} bytes a block "
              f"that carries {ceiling:.3f} Gb/s of T bits")

        # Gaps between a slot's calls: in a sweep, after a verdict that goes on, or after one that stops
        after_verdict = {}
        for key, verdicts in check["verdicts"].items():
            for index, target, sweep, both, stop in verdicts:
                after_verdict[(int(key, 16), index)] = (bool(stop), bool(both))
        gaps = []
        stops = []
        for key, count in check["calls"].items():
            tag = int(key, 16)
            for index in range(count - 1):
                core, slot, _, end, _ = calls[(tag, index)]
                next_core, next_slot, first, _, _ = calls[(tag, index + 1)]
                if (next_core, next_slot) != (core, slot) or first <= end:
                    problems.append(f"job {tag:#x} calls {index} and {index + 1} do not follow on one slot")
                    continue
                idle = int((~busy[core][end + 1 - base:first - base]).sum())
                if after_verdict.get((tag, index), (False,))[0]:
                    stops.append((end + 1, first, tag))
                gaps.append((after_verdict.get((tag, index)), core, slot, end + 1, first, idle,
                             interval_from <= end and first <= interval_to))
        if problems:
            self.result(label, False, "; ".join(problems))
            return

        def stats(values):
            values = sorted(values)
            return (f"min {values[0]}, mean {sum(values) / len(values):.1f}, median {values[len(values) // 2]}, "
                    f"max {values[-1]}") if values else "none"

        def mean(values):
            return sum(values) / len(values) if values else 0.0

        # A stop's gap holds the verdict, then the window change. Its verdict part is taken as
        # long as the median gap of verdicts that go on with the same reads.
        verdict_length = {}
        for both in (False, True):
            going = sorted(first - begin for kind, _, _, begin, first, _, _ in gaps if kind == (False, both))
            verdict_length[both] = going[len(going) // 2] if going else None

        RUNNING, NO_CALL, CHANGE, VERDICT = range(4)
        state = {(core, slot): np.full(size, NO_CALL, np.int8) for core in cores for slot in range(2)}
        for core, slot, first, end, _ in calls.values():
            state[(core, slot)][first - base:end - base + 1] = RUNNING
        for kind, core, slot, begin, first, _, _ in gaps:
            lane = state[(core, slot)]
            if kind is None:
                lane[begin - base:first - base] = RUNNING
            else:
                length = verdict_length[kind[1]] if kind[0] else None
                middle = first if length is None else min(first, begin + length)
                lane[begin - base:middle - base] = VERDICT
                lane[middle - base:first - base] = CHANGE

        for name, lo, hi in spans:
            inside = [gap for gap in gaps if lo <= gap[3] and gap[4] <= hi]
            normal = [gap for gap in inside if gap[0] is None]
            normal_idle = mean([gap[5] for gap in normal])
            print(f"{label}: {name}: {len(normal)} gaps between two calls of one sweep: slot gap "
                  f"{stats([first - begin for _, _, _, begin, first, _, _ in normal])}, engine idle "
                  f"{stats([gap[5] for gap in normal])}")
            for stop in (False, True):
                for both in (False, True):
                    found = [gap for gap in inside if gap[0] == (stop, both)]
                    if not found:
                        continue
                    print(f"{label}: {name}: {len(found)} verdicts that {'stop' if stop else 'go on'}, CRC of "
                          f"{'both blocks' if both else 'the target only'}: slot gap "
                          f"{stats([first - begin for _, _, _, begin, first, _, _ in found])}, engine idle "
                          f"{stats([gap[5] for gap in found])}, {mean([gap[5] for gap in found]) - normal_idle:.1f} "
                          f"more on average than in a gap of one sweep")

            # A long stop whose next call follows an input read of its job soon after waited for a load
            if verdict_length[True] is not None:
                waits = []
                for begin, first, tag in stops:
                    if lo <= begin and first <= hi and first - begin > 2 * verdict_length[True]:
                        before = [cycle for cycle in loads.get(tag, []) if cycle <= first]
                        if before:
                            waits.append(first - before[-1])
                if waits:
                    print(f"{label}: {name}: {len(waits)} stops take more than twice a verdict; the next call's "
                          f"first beat follows the job's last input read before it by {stats(waits)} cycles")

            # Charge each idle engine cycle to the state of its core's slots, verdicts first
            charged = {kind: 0 for kind in (VERDICT, CHANGE, NO_CALL, RUNNING)}
            for core in cores:
                idle = ~busy[core][lo - base:hi - base]
                cause = np.maximum(state[(core, 0)][lo - base:hi - base], state[(core, 1)][lo - base:hi - base])
                for kind in charged:
                    charged[kind] += int((idle & (cause == kind)).sum())
            core_cycles = len(cores) * (hi - lo)
            print(f"{label}: {name}: engine idle {sum(charged.values()) / core_cycles:.1%} of {core_cycles} core "
                  f"cycles: {charged[VERDICT] / core_cycles:.1%} while a slot takes a verdict, "
                  f"{charged[CHANGE] / core_cycles:.1%} while a slot changes windows after a stop, "
                  f"{charged[NO_CALL] / core_cycles:.1%} while a slot is before its job's first call or after its "
                  f"last, and {charged[RUNNING] / core_cycles:.1%} while both run their sweeps")

            # Price the second CRC pass: it lengthens a slot's verdict by the difference of the
            # two median gaps, and the engine idles in that time as often as in the rest of the verdict
            if verdict_length[False] is None or verdict_length[True] is None:
                continue
            extra = verdict_length[True] - verdict_length[False]
            if extra <= 0:
                print(f"{label}: {name}: verdicts that read both blocks take no longer than those on the "
                      f"target alone (median slot gap {verdict_length[True]} against {verdict_length[False]} "
                      f"cycles), so no cost of a second CRC pass is charged")
                continue
            shares = []
            for kind, core, _, begin, first, _, _ in inside:
                if kind is not None and kind[1]:
                    end = min(first, begin + verdict_length[True])
                    shares.append(float((~busy[core][begin - base:end - base]).mean()))
            print(f"{label}: {name}: the second CRC pass adds {extra} cycles to a slot's verdict; the engine "
                  f"idles in {mean(shares):.1%} of the verdict cycles of the {len(shares)} verdicts that read both "
                  f"blocks, about {extra * sum(shares) / core_cycles:.1%} of the core cycles")
        self.result(label, True, f"interval {rate_t:.3f} Gb/s of T bits, {seen_calls / total:.2f} calls a block, "
                    f"reported without a target")

    # Steps of a job change, each timed from the old job's last call on its slot
    CHANGE_STEPS = [
        ("old", "last_grant", "last call of the old job issued"),
        ("old", "window_end", "old window ends (last call written, last block handed over)"),
        ("old", "done_valid", "old job's output written, completion offered"),
        ("old", "done", "old completion taken by the job manager"),
        ("new", "start", "next job dispatched to the slot"),
        ("new", "copy", "profile copy granted"),
        ("new", "perm", "permutation copy ends"),
        ("new", "checked", "buffer lengths checked"),
        ("new", "context", "front end takes the context"),
        ("new", "load", "first load request taken (after its clear)"),
        ("new", "first_read", "first read of the job's input on the bus"),
        ("new", "loaded", "first transmission in the stores"),
        ("new", "promote", "next job promoted to the window"),
        ("new", "call", "first engine call"),
    ]

    def job_changes(self, check):
        """Marks of each change of a slot from one job to the next in dispatch order."""
        inputs = {job["tag"]: (job["in_addr"], job["in_len"]) for job in check["status"] if "in_addr" in job}
        reads = sorted((cycle, addr, beats) for _, cycle, _, addr, beats, _ in self.observed.of("AR"))
        histories = {}
        for cycle, core, slot, event, tag in self.observed.slots:
            histories.setdefault((core, slot), []).append((cycle, event, tag))
        changes = []
        for history in histories.values():
            times = {}
            for cycle, event, tag in history:
                times.setdefault(tag, {}).setdefault(event, cycle)
            order = sorted((marks["start"], tag) for tag, marks in times.items() if "start" in marks)
            for (_, old), (_, new) in zip(order, order[1:]):
                marks = {("old", event): cycle for event, cycle in times[old].items()}
                marks.update({("new", event): cycle for event, cycle in times[new].items()})
                if new in inputs:
                    addr, count = inputs[new]
                    after = marks.get(("new", "start"), 0)
                    first = [cycle for cycle, a, beats in reads if cycle >= after and overlaps(a, beats, addr, count)]
                    if first:
                        marks[("new", "first_read")] = first[0]
                changes.append(marks)
        return changes

    def job_change_steps(self, label, check):
        """Mean cycle of each step of a slot's job change, from the slot probes and the bus."""
        changes = [marks for marks in self.job_changes(check) if ("old", "last_grant") in marks]
        if not changes:
            print(f"{label}: no job change was recorded")
            return
        print(f"{label}: job change steps over {len(changes)} changes, mean cycle from the old job's last call "
              f"(range):")
        for side, event, text in self.CHANGE_STEPS:
            offsets = [marks[(side, event)] - marks[("old", "last_grant")] for marks in changes
                       if (side, event) in marks]
            if offsets:
                print(f"{label}:   {sum(offsets) / len(offsets):7.0f}  ({min(offsets)} to {max(offsets)})  {text}")
            else:
                print(f"{label}:      none  {text}")
        gaps = [marks[("new", "call")] - marks[("old", "last_grant")] for marks in changes if ("new", "call") in marks]
        if gaps:
            print(f"{label}: from the old job's last call to the new job's first call, mean {sum(gaps) / len(gaps):.0f} "
                  f"cycles over {len(gaps)} changes")

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_dir")
    parser.add_argument("--observed", help="record of the run (default: observed.txt in the case folder)")
    args = parser.parse_args()
    with open(os.path.join(args.case_dir, "expect.json")) as handle:
        expect = json.load(handle)
    observed_path = args.observed or os.path.join(args.case_dir, "observed.txt")
    if not os.path.exists(observed_path):
        print(f"check_top_case: {observed_path} is missing")
        print("0 passed, 1 failed")
        return 1
    try:
        observed = Observed(observed_path)
    except (ValueError, IndexError) as error:
        print(f"check_top_case: cannot read {observed_path}: {error}")
        print("0 passed, 1 failed")
        return 1
    checker = Checker(observed, expect["jobs"])
    if observed.end is None:
        checker.result("run", False, "the run did not reach its end")
    for job in expect["jobs"]:
        checker.job(job)
    for check in expect["checks"]:
        getattr(checker, check["type"])(check)
    print(f"check_top_case: {expect['case']}: {checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
