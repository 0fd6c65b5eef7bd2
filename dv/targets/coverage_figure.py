#!/usr/bin/env python3
"""Prefetch coverage H / M from the event counters that the two runs read over APB."""
import argparse
import re
import sys

FIELDS = re.compile(r"(\w+)=(\d+)")


def counters(path):
    with open(path) as log:
        for line in log:
            if line.startswith("COUNTERS "):
                return {key: int(value) for key, value in FIELDS.findall(line)}
    return None


def line_uses(path):
    """Correct-path first uses of each line read, by the requester credited with the read."""
    uses = {}
    with open(path) as table:
        for text in table:
            line, kind, count = text.split()
            uses.setdefault(kind, {})[line] = int(count)
    return uses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("off_log")
    parser.add_argument("on_log")
    parser.add_argument("--name", required=True)
    parser.add_argument("--floor", type=float, required=True)
    parser.add_argument("--off-uses", required=True)
    parser.add_argument("--on-uses", required=True)
    args = parser.parse_args()
    off = counters(args.off_log)
    on = counters(args.on_log)
    if off is None or on is None or off.get("prefetch_en") != 0 or on.get("prefetch_en") != 1:
        print(f"FAIL {args.name} counter lines missing or prefetch setting wrong")
        sys.exit(1)
    try:
        off_uses = line_uses(args.off_uses)
        on_uses = line_uses(args.on_uses)
    except (OSError, ValueError) as error:
        print(f"FAIL {args.name} line-use table unreadable: {error}")
        sys.exit(1)
    fetch_off = off_uses.get("KIND_FETCH", {})
    prefetch_on = on_uses.get("KIND_PREFETCH", {})
    line_misses = sum(fetch_off.values())
    line_hits = sum(min(count, prefetch_on.get(line, 0)) for line, count in fetch_off.items())
    line_coverage = line_hits / line_misses if line_misses else 0.0

    misses = off["demand_misses"]
    hits = on["pb_hits"] + on["mshr_merges"]
    coverage = hits / misses if misses else 0.0
    removed = 1.0 - on["demand_misses"] / misses if misses else 0.0
    # With prefetch off no line is allocated by a prefetch, so counters that follow the
    # review's definition of H read zero there. When they do not, the counter figure also
    # holds hits on lines that walks brought, and the line-use figure must meet the floor too.
    counters_exact = off["pb_hits"] == 0 and off["mshr_merges"] == 0
    verdict = "PASS" if (misses and line_misses and coverage <= 1.0 and coverage >= args.floor
                         and line_coverage >= args.floor) else "FAIL"
    print(f"{verdict} {args.name} coverage={coverage:.3f} floor={args.floor:.2f} "
          f"counters_follow_review_definition={int(counters_exact)} pb_hits_off={off['pb_hits']} "
          f"M_demand_misses_off={misses} H={hits} pb_hits_on={on['pb_hits']} "
          f"mshr_merges_on={on['mshr_merges']} mshr_merges_off={off['mshr_merges']} "
          f"demand_misses_on={on['demand_misses']} misses_removed={removed:.3f} "
          f"prefetches_issued_on={on['prefetches_issued']} "
          "counters=CNT2_off,CNT3_on,CNT4_on pb_hit_definition=specification "
          f"line_use_coverage={line_coverage:.3f} line_use_M={line_misses} line_use_H={line_hits} "
          f"line_uses_fetch_on={sum(on_uses.get('KIND_FETCH', {}).values())} "
          f"line_uses_walk_off={sum(off_uses.get('KIND_WALK', {}).values())} "
          f"line_uses_walk_on={sum(on_uses.get('KIND_WALK', {}).values())}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
