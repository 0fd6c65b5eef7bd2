#!/usr/bin/env python3
"""Synthetic branch traces for the sav_tage MPKI test, in the format of stream_to_trace.py:
loops of fixed trip count longer than the history, branches that repeat a branch 130 and 231
branches back, biased branches, random branches and a short loop between random branches."""
import argparse
import os
import random

BASE = 0x80000000


def write(folder, name, branches):
    with open(os.path.join(folder, name + ".trace"), "w") as trace:
        trace.write("instructions 0\n")
        for pc, taken in branches:
            trace.write(f"{pc:x} {int(taken)}\n")


def loops():
    # Trip counts above the longest history, so that only the loop predictor can find the
    # exit. Each loop branch sits in its own loop-table set (pc[3:1]).
    trips = [400, 650, 1000]
    branches = []
    for _ in range(10):
        for number, trip in enumerate(trips):
            pc = BASE + 0x1000 * (number + 1) + 2 * number
            branches.extend((pc, iteration != trip - 1) for iteration in range(trip))
    return branches


def correlated(rng):
    # Every period of 320 branches opens with two random branches. Branch 131 repeats the
    # first and branch 232 repeats the second; the rest have fixed outcomes.
    period = 320
    fixed = [rng.random() < 0.7 for _ in range(period)]
    branches = []
    for _ in range(80):
        first = rng.random() < 0.5
        second = rng.random() < 0.5
        for position in range(period):
            pc = BASE + 0x4000 + 4 * position
            if position == 0:
                taken = first
            elif position == 1:
                taken = second
            elif position == 131:
                taken = first
            elif position == 232:
                taken = second
            else:
                taken = fixed[position]
            branches.append((pc, taken))
    return branches


def biased(rng):
    bias = [rng.choice([0.02, 0.1, 0.2, 0.8, 0.9, 0.98]) for _ in range(64)]
    return [(BASE + 0x8000 + 6 * n, rng.random() < bias[n])
            for n in (rng.randrange(64) for _ in range(8000))]


def short_loop(rng):
    # A loop branch of trip count 5 between random branches, so that only the loop predictor
    # can find the exit.
    branches = []
    for _ in range(2000):
        for iteration in range(5):
            branches.append((BASE + 0x10000, iteration != 4))
            branches.append((BASE + 0x10008, rng.random() < 0.5))
    return branches


def uniform(rng):
    return [(BASE + 0xC000 + 10 * n, rng.random() < 0.5)
            for n in (rng.randrange(64) for _ in range(5000))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    rng = random.Random(args.seed)
    write(args.folder, "loop", loops())
    write(args.folder, "correlated", correlated(rng))
    write(args.folder, "biased", biased(rng))
    write(args.folder, "random", uniform(rng))
    write(args.folder, "short_loop", short_loop(rng))


if __name__ == "__main__":
    main()
