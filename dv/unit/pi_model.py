#!/usr/bin/env python3
"""Floating-point model of the tracking PI loop, checked against a testbench log."""

import sys

import numpy as np

STEP = 2.0**18
INTEG_MAX = 2.0**23 - 1
INTEG_MIN = -(2.0**23)
RD_DQS = 1
WR_DQS = 4


def shape(u, dead_band, step, move_max):
    magnitude = np.floor(abs(u) / STEP + 0.5)
    if magnitude <= dead_band:
        return 0
    return int(np.sign(u) * min(magnitude, step, move_max))


def check(path):
    errors = []
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines or lines[0][0] != "B":
        return ["log has no build line"], {}
    subch, nibbles, ranks, code_width = (int(v) for v in lines[0][1:5])
    move_max = 2 ** (code_width - 1) - 1

    # Fixed-point loop in doubles, and the unclamped real-valued loop beside it
    integ = np.zeros((subch, nibbles))
    ideal = np.zeros((subch, nibbles))
    ideal_valid = np.ones((subch, nibbles), dtype=bool)
    pending = np.zeros((subch, nibbles), dtype=int)
    pending_ranks = np.zeros((subch, nibbles, ranks), dtype=bool)
    pending_since = np.zeros((subch, nibbles), dtype=np.int64)
    committed = np.zeros((subch, ranks, nibbles), dtype=bool)
    figures = {"updates": 0, "moves": 0, "bound_checks": 0, "worst_rounding": 0.0}
    end = None

    for fields in lines[1:]:
        kind = fields[0]
        if kind == "C":
            cycle, s, r, n, field = (int(v) for v in fields[1:6])
            if field == RD_DQS:
                committed[s, r, n] = True
                pending[s, n] = 0
                pending_ranks[s, n, :] = False
        elif kind == "F":
            s = int(fields[2])
            integ[s, :] = 0.0
            ideal[s, :] = 0.0
            ideal_valid[s, :] = True
            pending[s, :] = 0
            pending_ranks[s, :, :] = False
        elif kind == "E":
            cycle, s, kp, ki, dead_band, step = (int(v) for v in fields[1:7])
            counts = np.array([float(v) for v in fields[7:7 + nibbles]])
            for n in range(nibbles):
                if pending[s, n] != 0:
                    continue
                d = counts[n]
                integ[s, n] = min(max(integ[s, n] + ki * d, INTEG_MIN), INTEG_MAX)
                ideal[s, n] += ki * d
                if ideal[s, n] != integ[s, n]:
                    ideal_valid[s, n] = False
                u = kp * d + integ[s, n]
                move = shape(u, dead_band, step, move_max)
                figures["updates"] += 1

                # Bound against the real-valued loop: rounding to whole steps only
                if ideal_valid[s, n]:
                    exact = (kp * d + ideal[s, n]) / STEP
                    rounded = np.floor(abs(exact) + 0.5)
                    error = abs(abs(exact) - rounded)
                    figures["bound_checks"] += 1
                    figures["worst_rounding"] = max(figures["worst_rounding"], error)
                    if error > 0.5:
                        errors.append(f"cycle {cycle} subchannel {s} nibble {n}: rounding error {error:.3f} steps")
                    if move != 0 and abs(move) < step and abs(abs(move) - abs(exact)) > 0.5:
                        errors.append(f"cycle {cycle} subchannel {s} nibble {n}: move {move} is {abs(move) - abs(exact):.3f} steps from the ideal loop")
                    if move == 0 and abs(exact) >= dead_band + 0.5:
                        errors.append(f"cycle {cycle} subchannel {s} nibble {n}: no move with the ideal loop at {exact:.3f} steps")

                if move != 0 and committed[s, :, n].any():
                    pending[s, n] = move
                    pending_ranks[s, n, :] = committed[s, :, n]
                    pending_since[s, n] = cycle
        elif kind == "M":
            cycle, s, r, n, field, move = (int(v) for v in fields[1:7])
            figures["moves"] += 1
            if field != RD_DQS:
                continue
            if pending[s, n] == 0 or not pending_ranks[s, n, r]:
                errors.append(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: move {move} not predicted")
                continue
            if move != pending[s, n]:
                errors.append(f"cycle {cycle} subchannel {s} rank {r} nibble {n}: move {move}, model {pending[s, n]}")
            pending_ranks[s, n, r] = False
            if not pending_ranks[s, n].any():
                pending[s, n] = 0
        elif kind == "Z":
            end = int(fields[1])

    if end is None:
        errors.append("log ends without its closing line")
    for s, n in zip(*np.nonzero(pending)):
        errors.append(f"subchannel {s} nibble {n}: model move {pending[s, n]} from cycle {pending_since[s, n]} never landed")
    if figures["updates"] == 0:
        errors.append("no update in the log")
    return errors, figures


def main():
    if len(sys.argv) != 2:
        print("usage: pi_model.py <log>")
        return 2
    try:
        errors, figures = check(sys.argv[1])
    except (OSError, ValueError, IndexError) as problem:
        errors, figures = [f"cannot read {sys.argv[1]}: {problem}"], {}
    for line in errors[:20]:
        print(f"pi_model mismatch: {line}")
    if figures:
        print(f"pi_model: {figures['updates']} updates, {figures['moves']} moves, "
              f"{figures['bound_checks']} bound checks, worst rounding {figures['worst_rounding']:.3f} steps "
              f"(bound 0.5 step, integrator clamp at 32 steps)")
    if errors:
        print(f"pi_model FAILED: {len(errors)} mismatches")
        return 1
    print("pi_model PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
