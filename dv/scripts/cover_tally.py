#!/usr/bin/env python3
"""Compares the covergroup bins of one top-level run with the testbench's own
counts from the ports (the "tally" lines of its log).

Usage: cover_tally.py DATA_FILE LOG_FILE
"""
import re
import sys

REASONS = {"not_ready": 1, "not_established": 2, "no_window": 3, "no_cwnd": 4,
           "rate_limited": 5, "busy": 6, "template_invalid": 7, "buffer_full": 8}
STATUSES = {"ok": 0, "bad_state": 1, "too_long": 2, "not_supported": 3, "dma_error": 4,
            "bad_opcode": 5}
OUTCOMES = {"cg_outcome_abort_session": 1, "cg_outcome_late_session": 2,
            "cg_outcome_nodec_session": 3}
AGES = {"cg_trig_before_host_end": "before_host", "cg_trig_after_host_end": "after_host",
        "cg_trig_before_ack_end": "before_ack", "cg_trig_after_ack_end": "after_ack"}
POSITIONS = {"below": "below", "at": "at", "within_window": "within", "above": "above"}
STATES = {"established": "ESTABLISHED", "fin_wait_2": "FIN_WAIT_2", "time_wait": "TIME_WAIT"}


def bins(path):
    counts = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") == "covergroup":
                counts[fields["h"]] = counts.get(fields["h"], 0) + int(match.group(2))
    return counts


def tally(path):
    expected = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("tally "):
                continue
            words = line.split()
            if words[1] == "rst_window":
                for position in words[3:]:
                    key = ("rst", words[2], position)
                    expected[key] = expected.get(key, 0) + 1
                continue
            if words[1] == "outcome":
                group = ("outcome", int(words[2]))
                pairs = words[4:]
            else:
                group = (words[1],)
                pairs = words[3:]
            for pair in pairs:
                if pair == "none":
                    continue
                key, count = pair.split(":")
                expected[group + (int(key),)] = int(count)
    return expected


def key_of(name):
    parts = name.split(".")
    group, bin_name = parts[0], parts[-1]
    if group == "cg_trig_refusal":
        return ("refusal", REASONS[bin_name])
    if group == "cg_completion_status":
        return ("completion", STATUSES[bin_name])
    if group in OUTCOMES:
        return ("outcome", OUTCOMES[group], int(re.search(r"(\d+)", bin_name).group(1)))
    if group in AGES:
        return (AGES[group], int(re.search(r"(\d+)$", bin_name).group(1)))
    if group == "cg_rst_window" and parts[1] == "x_state_position":
        state, position = bin_name.split("__") if "__" in bin_name else bin_name.split(".", 1)
        return ("rst", STATES[state], POSITIONS[position])
    return None


def main():
    got = bins(sys.argv[1])
    expected = tally(sys.argv[2])
    have_rst = any(key[0] == "rst" for key in expected)
    compared = 0
    differ = 0
    seen = set()
    for name in sorted(got):
        key = key_of(name)
        if key is None or (key[0] == "rst" and not have_rst):
            continue
        seen.add(key)
        want = expected.get(key, 0)
        compared += 1
        mark = "same" if want == got[name] else "DIFFERS"
        differ += want != got[name]
        if got[name] or want:
            print(f"{name}: bin {got[name]}, tally {want} {mark}")
    for key in sorted(set(expected) - seen, key=str):
        print(f"{key}: tally {expected[key]} with no bin")
    print(f"cover_tally: {compared} bins compared, {differ} differ")
    return 1 if differ else 0


if __name__ == "__main__":
    sys.exit(main())
