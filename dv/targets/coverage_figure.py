#!/usr/bin/env python3
"""Prefetch coverage of the accesses that were demand misses with prefetch off."""
import argparse
import re
import sys

FIELDS = re.compile(r"(\w+)=(\d+)")
COVERED = ("LOOKUP_PB_HIT", "LOOKUP_MERGE")


def counters(path):
    with open(path) as log:
        for line in log:
            if line.startswith("COUNTERS "):
                return {key: int(value) for key, value in FIELDS.findall(line)}
    return None


def accesses(path):
    """Stream index of each access in the window, with its line and outcome."""
    table = {}
    with open(path) as records:
        for text in records:
            index, line, outcome = text.split()
            table[int(index)] = (line, outcome)
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("off_log")
    parser.add_argument("on_log")
    parser.add_argument("--name", required=True)
    parser.add_argument("--floor", type=float, required=True)
    parser.add_argument("--off-accesses", required=True)
    parser.add_argument("--on-accesses", required=True)
    args = parser.parse_args()
    off = counters(args.off_log)
    on = counters(args.on_log)
    if off is None or on is None or off.get("prefetch_en") != 0 or on.get("prefetch_en") != 1:
        print(f"FAIL {args.name} counter lines missing or prefetch setting wrong")
        sys.exit(1)
    try:
        off_accesses = accesses(args.off_accesses)
        on_accesses = accesses(args.on_accesses)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.name} access table unreadable: {error}")
        sys.exit(1)
    if not off_accesses or not on_accesses:
        print(f"FAIL {args.name} no accesses recorded")
        sys.exit(1)

    # The two windows open and close at the same stream positions, give or take the packet
    # in flight, so only the accesses inside both are judged.
    first = max(min(off_accesses), min(on_accesses))
    last = min(max(off_accesses), max(on_accesses))
    misses = [index for index, (line, outcome) in off_accesses.items()
              if first <= index <= last and outcome == "LOOKUP_DEMAND_MISS"]
    outside = sum(1 for index, (line, outcome) in off_accesses.items()
                  if not first <= index <= last and outcome == "LOOKUP_DEMAND_MISS")
    unmatched = [index for index in misses
                 if index not in on_accesses or on_accesses[index][0] != off_accesses[index][0]]
    outcomes = {}
    for index in misses:
        if index not in unmatched:
            outcome = on_accesses[index][1]
            outcomes[outcome] = outcomes.get(outcome, 0) + 1
    covered = sum(outcomes.get(outcome, 0) for outcome in COVERED)
    share = covered / len(misses) if misses else 0.0

    ratio_misses = off["demand_misses"]
    ratio = (on["pb_hits"] + on["mshr_merges"]) / ratio_misses if ratio_misses else 0.0
    verdict = "PASS" if misses and not unmatched and share >= args.floor else "FAIL"
    print(f"{verdict} {args.name} coverage_share={share:.3f} floor={args.floor:.2f} "
          f"demand_miss_accesses_off={len(misses)} covered={covered} "
          f"as_pb_hits={outcomes.get('LOOKUP_PB_HIT', 0)} "
          f"as_merges={outcomes.get('LOOKUP_MERGE', 0)} "
          f"still_demand_misses={outcomes.get('LOOKUP_DEMAND_MISS', 0)} "
          f"other_hits={outcomes.get('LOOKUP_NONE', 0)} unmatched_accesses={len(unmatched)} "
          f"misses_outside_common_window={outside} judged_stream_range={first}-{last} "
          f"counter_ratio={ratio:.3f} demand_misses_off={ratio_misses} "
          f"pb_hits_on={on['pb_hits']} mshr_merges_on={on['mshr_merges']} "
          f"demand_misses_on={on['demand_misses']} prefetches_issued_on={on['prefetches_issued']}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
