#!/usr/bin/env python3

import argparse
import json
import sys
from pathlib import Path

TAGS = 4
INPUT_LEAD = 128
CHECK = 48


def release(strobe, cfg):
    return strobe + cfg["latency"] + ((cfg["re_count"] - 1) * cfg["pacing"] >> 16) + 1


class Tags:
    """Tag allocation of the timing unit, enough to place strobes that are never refused."""

    def __init__(self):
        self.last = TAGS - 1
        self.free_from = [0] * TAGS

    def take(self, cycle, hold):
        for step in range(1, TAGS + 1):
            tag = (self.last + step) % TAGS
            if self.free_from[tag] <= cycle:
                self.last = tag
                self.free_from[tag] = hold
                return tag
        return None

    def next_tag(self, cycle):
        for step in range(1, TAGS + 1):
            tag = (self.last + step) % TAGS
            if self.free_from[tag] <= cycle:
                return tag
        return None


def symbol(index, after, config=None, samples=None, channel=None):
    item = {"slot": 0, "symbol": index % 14, "strobe": "nr" if after is None else {"after": after}}
    if config:
        item["config"] = config
    if channel:
        item["channel"] = channel
    else:
        item["descriptor"] = "reuse"
    if samples is not None:
        item["samples"] = samples
    return item


# INGEST LONG RUN

def ingest_run(rounds, spacing, cut_count, first_count, first_sent, first_cut, omit):
    """Tag 0 is cut at first_cut with REs buffered past it, then carries one-RE symbols only,
    while the other tags carry symbols that the next strobe cuts. A last symbol on tag 0
    omits REs whose entries held the cut REs of the first."""
    base = {"per_slot": 1, "latency": 320, "pacing": 0x20000}
    tags = Tags()
    now = 0
    symbols = []
    cfg = dict(base, re_count=first_count)
    first_release = release(now, cfg)
    tags.take(now, first_release)
    symbols.append(symbol(0, None, {"per_slot": 1, "latency": 320, "pacing": "0x20000",
                                    "re_count": first_count},
                          {"timing": "fast", "count": first_sent}, {"model": "rayleigh", "snr_db": 30}))
    count = first_count
    gap = 2 * first_cut
    uses = [1, 0, 0, 0]
    flushes = 1
    while len(symbols) < rounds or tags.next_tag(now + gap) != 0:
        now += gap
        tag = tags.next_tag(now)
        if tag is None:
            sys.exit(f"no free tag on cycle {now}")
        # A cut symbol needs its tag back four strobes later, so only once tag 0 is free again
        want = 1
        if tag != 0 and len(symbols) % 2 and now >= first_release:
            want = cut_count
        cfg = dict(base, re_count=want)
        tags.take(now, release(now, cfg))
        uses[tag] += 1
        if want > 1:
            flushes += 1
        config = {"re_count": want} if want != count else None
        count = want
        symbols.append(symbol(len(symbols), gap, config, {"timing": "fast"}))
        gap = spacing

    # The last symbol on tag 0
    now += gap
    symbols.append(symbol(len(symbols), gap, {"re_count": first_count},
                          {"timing": "fast", "omit": omit}))
    uses[0] += 1
    return symbols, uses, flushes


def main():
    parser = argparse.ArgumentParser(description="Write the definitions of the long top-level runs.")
    parser.add_argument("run", choices=["ingest"])
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    if args.run == "ingest":
        # The first symbol's beats end before the cut, so that the cutting strobe's beat is on time
        omit = [1, 2, 75, 500, 501, 502, 700, 800, 900, 998, 1023]
        symbols, uses, flushes = ingest_run(rounds=1100, spacing=120, cut_count=80, first_count=1100,
                                            first_sent=1000, first_cut=500, omit=omit)
        definition = {
            "num_pe": 24,
            "description": (f"Written by dv/tests/gen_long_runs.py. Tag 0 is cut at RE 500 with REs "
                            f"500 to 998 buffered, then carries {uses[0] - 2} one-RE symbols while "
                            f"the other tags carry one-RE symbols and 80-RE symbols cut at RE 60 by "
                            f"the next strobe, and the last symbol on tag 0 omits REs whose entries "
                            f"held the cut REs of the first."),
            "seed": 170,
            "symbols": symbols,
            "model_counts": {"symbols_on_one_tag": uses[0], "miss_over_flushed_same_tag": len(omit) - 4,
                             "miss_over_same_tag_symbols_apart": uses[0] - 1},
            "counters": {"FLUSHES": flushes, "ERASURES": len(omit), "LATE_SAMPLE": 0, "SEQUENCE": 0,
                         "REFUSED": 0},
        }
    args.out.parent.mkdir(parents=True, exist_ok=True)
    lines = ",\n    ".join(json.dumps(item) for item in definition.pop("symbols"))
    text = json.dumps(definition, indent=2)
    text = text[:-2] + ',\n  "symbols": [\n    ' + lines + "\n  ]\n}\n"
    json.loads(text)
    args.out.write_text(text)


if __name__ == "__main__":
    main()
