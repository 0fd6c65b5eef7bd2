#!/usr/bin/env python3
"""Prefetch on the jump chain against the same chain with prefetch off."""
import argparse
import re
import sys

FIELDS = re.compile(r"(\w+)=([\d,-]+)")


def chain_line(path):
    with open(path) as log:
        for line in log:
            if line.startswith("CHAIN "):
                return dict(FIELDS.findall(line))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("off_log")
    parser.add_argument("on_log")
    parser.add_argument("--name", required=True)
    parser.add_argument("--ceiling", type=float, required=True)
    parser.add_argument("--depth", type=int, required=True)
    args = parser.parse_args()
    off = chain_line(args.off_log)
    on = chain_line(args.on_log)
    if off is None or on is None or off["prefetch_en"] != "0" or on["prefetch_en"] != "1":
        print(f"FAIL {args.name} chain lines missing or prefetch setting wrong")
        sys.exit(1)

    misses_off = int(off["demand_misses"])
    misses_on = int(on["demand_misses"])
    windows = int(on["windows"])
    rising = int(on["windows_with_prefetches"])
    share = misses_on / misses_off if misses_off else 1.0
    depth_ok = on["throttle_depth"] == off["throttle_depth"] == str(args.depth)
    verdict = "PASS" if (misses_off and depth_ok and rising == windows
                         and share <= args.ceiling) else "FAIL"
    # The ceiling is the complement of the coverage target: prefetch that follows the FTQ
    # must turn at least 70% of the misses of the prefetch-off run into PB hits or merges.
    print(f"{verdict} {args.name} window={on['window']} windows_with_prefetches={rising} "
          f"of {windows} prefetches_issued={on['issued']} demand_misses_on={misses_on} "
          f"demand_misses_off={misses_off} on_over_off={share:.3f} ceiling={args.ceiling:.2f} "
          f"ceiling_reason=prefetch_following_the_FTQ_must_remove_at_least_the_70%_of_misses_"
          f"of_the_coverage_target throttle_depth={on['throttle_depth']} "
          f"issued_per_window={on['issued_per_window']} "
          f"misses_per_window_on={on['misses_per_window']} "
          f"misses_per_window_off={off['misses_per_window']}")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
